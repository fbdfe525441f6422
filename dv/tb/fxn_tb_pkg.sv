// Testbench constants, stores and reference model

package fxn_tb_pkg;

  // Host window registers
  localparam int unsigned RegCap = 'h0000;
  localparam int unsigned RegCapHigh = 'h0004;
  localparam int unsigned RegVs = 'h0008;
  localparam int unsigned RegIntms = 'h000C;
  localparam int unsigned RegIntmc = 'h0010;
  localparam int unsigned RegCc = 'h0014;
  localparam int unsigned RegCsts = 'h001C;
  localparam int unsigned RegAqa = 'h0024;
  localparam int unsigned RegAsq = 'h0028;
  localparam int unsigned RegAcq = 'h0030;
  localparam int unsigned RegDoorbell = 'h1000;
  localparam int unsigned RegMsixTable = 'h2000;
  localparam int unsigned RegMsixPba = 'h3000;

  // Firmware window registers
  localparam int unsigned FwBase = 'h1_0000;
  localparam int unsigned FwVersion = FwBase + 'h0000;
  localparam int unsigned FwCtrlState = FwBase + 'h0004;
  localparam int unsigned FwEvtStatus = FwBase + 'h0008;
  localparam int unsigned FwIrqMask = FwBase + 'h000C;
  localparam int unsigned FwEvtPop = FwBase + 'h0010;
  localparam int unsigned FwIoCfg = FwBase + 'h0014;
  localparam int unsigned FwAdmitWindow = FwBase + 'h0018;
  localparam int unsigned FwReadCap = FwBase + 'h001C;
  localparam int unsigned FwCoalTick = FwBase + 'h0020;
  localparam int unsigned FwArb = FwBase + 'h0024;
  localparam int unsigned FwQcmdQid = FwBase + 'h0100;
  localparam int unsigned FwQcmdSize = FwBase + 'h0104;
  localparam int unsigned FwQcmdBase = FwBase + 'h0108;
  localparam int unsigned FwQcmdAttr = FwBase + 'h0110;
  localparam int unsigned FwQcmdOp = FwBase + 'h0114;
  localparam int unsigned FwQcmdStatus = FwBase + 'h0118;
  localparam int unsigned FwAdmStatus = FwBase + 'h0200;
  localparam int unsigned FwAdmPop = FwBase + 'h0204;
  localparam int unsigned FwAdmCplDw0 = FwBase + 'h0208;
  localparam int unsigned FwAdmCplPost = FwBase + 'h020C;
  localparam int unsigned FwAdmSqe = FwBase + 'h0240;
  localparam int unsigned FwNamespace = FwBase + 'h1000;
  localparam int unsigned FwTenant = FwBase + 'h1800;
  localparam int unsigned FwVecCfg = FwBase + 'h2000;

  // AXI responses
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  // Sizes
  localparam int unsigned QueueCount = 129;
  localparam int unsigned NamespaceCount = 32;
  localparam int unsigned TenantCount = 32;
  localparam int unsigned VectorCount = 129;
  localparam longint unsigned PageBytes = 4096;

  // Queue operations and status
  localparam int unsigned QopCreateSq = 1;
  localparam int unsigned QopCreateCq = 2;
  localparam int unsigned QopDeleteSq = 3;
  localparam int unsigned QopDeleteCq = 4;
  localparam int unsigned QstDone = 0;
  localparam int unsigned QstBadQid = 1;
  localparam int unsigned QstExists = 2;
  localparam int unsigned QstMissing = 3;
  localparam int unsigned QstCqInUse = 4;
  localparam int unsigned QstNoCq = 5;
  localparam int unsigned QstBadSize = 6;
  localparam int unsigned QstBadBase = 7;
  localparam int unsigned QstNotReady = 8;

  // Events
  localparam int unsigned EvDbInvalidReg = 'h01;
  localparam int unsigned EvDbInvalidValue = 'h02;
  localparam int unsigned EvSqFetchError = 'h03;
  localparam int unsigned EvCqWriteError = 'h04;
  localparam int unsigned EvQcmdDone = 'h05;
  localparam int unsigned EvSqDeleted = 'h06;
  localparam int unsigned EvCtrlStopped = 'h08;
  localparam int unsigned EvCtrlCleared = 'h09;
  localparam int unsigned EvCtrlReady = 'h0A;
  localparam int unsigned EvMsixWriteError = 'h0B;

  // Opcodes
  localparam bit [7:0] OpFlush = 8'h00;
  localparam bit [7:0] OpWrite = 8'h01;
  localparam bit [7:0] OpRead = 8'h02;
  localparam bit [7:0] OpCompare = 8'h05;

  // Media operations and status
  localparam int unsigned MediaRead = 1;
  localparam int unsigned MediaWrite = 2;
  localparam int unsigned MediaFlush = 3;
  localparam int unsigned MediaWriteZeroes = 4;
  localparam int unsigned MediaWriteUncorr = 5;
  localparam int unsigned MediaDeallocate = 6;
  localparam int unsigned MediaOk = 0;
  localparam int unsigned MediaWriteFault = 1;
  localparam int unsigned MediaUnrecoveredRead = 2;
  localparam int unsigned MediaAborted = 3;
  localparam int unsigned MediaInternal = 4;

  // Completion status, {DNR, M, CRD, SCT, SC} as in CQE bits 31:17
  localparam bit [14:0] StSuccess = 15'h0000;
  localparam bit [14:0] StInvalidOpcode = {1'b1, 3'b000, 3'd0, 8'h01};
  localparam bit [14:0] StInvalidField = {1'b1, 3'b000, 3'd0, 8'h02};
  localparam bit [14:0] StDataTransfer = {1'b0, 3'b000, 3'd0, 8'h04};
  localparam bit [14:0] StInternal = {1'b0, 3'b000, 3'd0, 8'h06};
  localparam bit [14:0] StAbortSqDeletion = {1'b0, 3'b000, 3'd0, 8'h08};
  localparam bit [14:0] StFailedFused = {1'b0, 3'b000, 3'd0, 8'h09};
  localparam bit [14:0] StMissingFused = {1'b0, 3'b000, 3'd0, 8'h0A};
  localparam bit [14:0] StInvalidNamespace = {1'b1, 3'b000, 3'd0, 8'h0B};
  localparam bit [14:0] StPrpOffset = {1'b1, 3'b000, 3'd0, 8'h13};
  localparam bit [14:0] StLbaRange = {1'b1, 3'b000, 3'd0, 8'h80};
  localparam bit [14:0] StWriteFault = {1'b0, 3'b000, 3'd2, 8'h80};
  localparam bit [14:0] StUnrecoveredRead = {1'b0, 3'b000, 3'd2, 8'h81};
  localparam bit [14:0] StDeallocated = {1'b0, 3'b000, 3'd2, 8'h87};
  localparam bit [14:0] StGuardCheck = {1'b0, 3'b000, 3'd2, 8'h82};
  localparam bit [14:0] StAppTagCheck = {1'b0, 3'b000, 3'd2, 8'h83};
  localparam bit [14:0] StRefTagCheck = {1'b0, 3'b000, 3'd2, 8'h84};
  localparam bit [14:0] StCompareFailure = {1'b0, 3'b000, 3'd2, 8'h85};
  localparam bit [14:0] StInvalidPi = {1'b1, 3'b000, 3'd1, 8'h81};
  localparam bit [14:0] StAtomicUnit = {1'b1, 3'b000, 3'd0, 8'h14};
  localparam bit [14:0] StSglSegment = {1'b1, 3'b000, 3'd0, 8'h0D};
  localparam bit [14:0] StSglCount = {1'b1, 3'b000, 3'd0, 8'h0E};
  localparam bit [14:0] StDataSglLength = {1'b1, 3'b000, 3'd0, 8'h0F};
  localparam bit [14:0] StMetaSglLength = {1'b1, 3'b000, 3'd0, 8'h10};
  localparam bit [14:0] StSglType = {1'b1, 3'b000, 3'd0, 8'h11};
  localparam bit [14:0] StSglOffset = {1'b1, 3'b000, 3'd0, 8'h16};
  localparam bit [14:0] StCmdSizeLimit = {1'b1, 3'b000, 3'd1, 8'h83};

  // Compare-and-Write pair longer than ACWU + 1 blocks
  localparam bit [14:0] CawTooLargeFirst = StAtomicUnit;
  localparam bit [14:0] CawTooLargeSecond = StAtomicUnit;

  typedef bit [7:0] byte_t;
  typedef byte_t bytes_t[];
  typedef longint unsigned addr_t;

  // Name a status for messages
  function automatic string status_name(bit [14:0] status);
    case (status)
      StSuccess: return "Success";
      StInvalidOpcode: return "Invalid Command Opcode";
      StInvalidField: return "Invalid Field in Command";
      StDataTransfer: return "Data Transfer Error";
      StInternal: return "Internal Error";
      StAbortSqDeletion: return "Aborted due to SQ Deletion";
      StFailedFused: return "Failed Fused Command";
      StMissingFused: return "Missing Fused Command";
      StInvalidNamespace: return "Invalid Namespace or Format";
      StPrpOffset: return "PRP Offset Invalid";
      StLbaRange: return "LBA Out of Range";
      StWriteFault: return "Write Fault";
      StUnrecoveredRead: return "Unrecovered Read Error";
      StDeallocated: return "Deallocated or Unwritten Logical Block";
      StGuardCheck: return "Guard Check Error";
      StAppTagCheck: return "Application Tag Check Error";
      StRefTagCheck: return "Reference Tag Check Error";
      StCompareFailure: return "Compare Failure";
      StInvalidPi: return "Invalid Protection Information";
      StAtomicUnit: return "Atomic Write Unit Exceeded";
      StSglSegment: return "Invalid SGL Segment Descriptor";
      StSglCount: return "Invalid Number of SGL Descriptors";
      StDataSglLength: return "Data SGL Length Invalid";
      StMetaSglLength: return "Metadata SGL Length Invalid";
      StSglType: return "SGL Descriptor Type Invalid";
      StSglOffset: return "SGL Offset Invalid";
      StCmdSizeLimit: return "Command Size Limit Exceeded";
      default: return $sformatf("status %04h", status);
    endcase
  endfunction

  // Address interval with an owner
  class fxn_tb_range;
    addr_t low;
    addr_t high;
    int owner;
    int hits;

    function new(addr_t low, addr_t high, int owner = -1, int hits = -1);
      this.low = low;
      this.high = high;
      this.owner = owner;
      this.hits = hits;
    endfunction

    function bit overlaps(addr_t first, addr_t last_excl);
      return first < high && low < last_excl;
    endfunction
  endclass

  function automatic fxn_tb_range make_range(addr_t low, addr_t high, int owner = -1, int hits = -1);
    fxn_tb_range range = new(low, high, owner, hits);
    return range;
  endfunction

  // Namespace entry as programmed
  class fxn_tb_namespace;
    bit valid;
    bit extended;
    bit lba4k;
    bit boundary_en;
    int unsigned pi_type;
    bit guard32;
    bit dulbe;
    int unsigned tenant;
    int unsigned md_bytes;
    int unsigned granule_shift;
    longint unsigned nsze;
    bit [31:0] read_pattern;
    bit mam;
    int unsigned nabo;
    int unsigned awun;
    int unsigned awupf;
    int unsigned acwu;
    int unsigned bucket_base;
    int unsigned bucket_shift;
    int unsigned mssrl = 65535;
    int unsigned msrc = 127;
    longint unsigned mcl = 32'hFFFF_FFFF;

    function int unsigned block_bytes();
      return lba4k ? 4096 : 512;
    endfunction

    function int unsigned pi_bytes();
      if (pi_type == 0) return 0;
      return guard32 ? 16 : 8;
    endfunction

    // Atomic unit index of a block, boundaries at NABO + k * 2^GRANULE_SHIFT
    function longint unit_of(longint unsigned lba);
      longint offset = longint'(lba) - longint'(nabo);
      return offset >>> granule_shift;
    endfunction

    function bit usable();
      return md_bytes % 8 == 0 && md_bytes <= 64 && md_bytes >= pi_bytes();
    endfunction

    function bit [31:0] word0();
      return {3'b0, 5'(granule_shift), 1'b0, 7'(md_bytes), 2'b0, mam, 5'(tenant), dulbe, guard32,
              2'(pi_type), boundary_en, lba4k, extended, valid};
    endfunction

    function bit [31:0] word_atomic();
      return {16'(awun), 16'(nabo)};
    endfunction

    function bit [31:0] word_copy();
      return {8'b0, 8'(msrc), 16'(mssrl)};
    endfunction

    function bit [31:0] word_buckets();
      return {4'(bucket_shift), 2'b0, 10'(bucket_base), 16'(acwu)};
    endfunction
  endclass

  typedef class fxn_tb_cmd;
  typedef class fxn_tb_cmd_detail;

  // Model of further commands, asked by the environment before its own rules
  virtual class fxn_tb_extension;
    virtual function bit predict_checks(fxn_tb_cmd cmd);
      return 0;
    endfunction

    virtual function bit media_request(int unsigned op, int unsigned ns, longint unsigned slba,
                                       int unsigned nlb, bit fua, bit limited_retry, bit deac);
      return 0;
    endfunction

    virtual function bit open_ranges(fxn_tb_cmd cmd);
      return 0;
    endfunction

    virtual function bit snapshot(fxn_tb_cmd cmd);
      return 0;
    endfunction

    virtual function bit check_effects(fxn_tb_cmd cmd, bit [14:0] status);
      return 0;
    endfunction

    // A block that another command alive at the same time may have changed
    virtual function bit block_excused(fxn_tb_cmd cmd, longint unsigned lba);
      return 0;
    endfunction
  endclass

  // Submission queue as the host sees it
  class fxn_tb_sq;
    int qid;
    bit exists;
    addr_t base;
    int unsigned entries;
    int unsigned tail;
    int unsigned head;
    longint unsigned submitted;
    longint unsigned head_count;
    int unsigned tail_rung;
    int unsigned cq;
    int unsigned tenant;
    int unsigned prio;
    bit [15:0] next_cid;
    fxn_tb_cmd last_cmd;
  endclass

  // Completion queue as the host sees it
  class fxn_tb_cq;
    int qid;
    bit exists;
    addr_t base;
    int unsigned entries;
    int unsigned expected_index;
    bit phase;
    int unsigned head;
    int unsigned head_rung;
    int unsigned vector;
    bit interrupts;
    bit hold;
  endclass

  // One submitted command and its prediction
  class fxn_tb_cmd;
    int id;
    int sqid;
    bit [15:0] cid;
    int unsigned sq_index;
    longint unsigned sq_position;
    bit [31:0] dw[16];
    bit [7:0] opcode;
    bit [1:0] fuse;
    bit [1:0] psdt;
    bit fua;
    bit limited_retry;
    bit [31:0] nsid;
    longint unsigned slba;
    int unsigned nlb;
    addr_t prp1;
    addr_t prp2;
    addr_t mptr;

    bit [14:0] allowed[$];
    bit [31:0] dw0;
    bit validated;
    bit deletion_race;
    bit may_vanish;
    bit done;
    longint unsigned submit_cycle;
    longint unsigned done_cycle;

    int unsigned ns_index;
    int unsigned block_bytes;
    int unsigned md_bytes;
    int unsigned media_md;
    bit extended;
    bit dulbe;
    bit [31:0] read_pattern;
    addr_t pages[$];
    addr_t list_pages[$];
    longint unsigned data_length;
    bytes_t write_image[$];
    bytes_t old_image[$];
    bit old_dealloc[$];

    // Protection information fields
    bit [3:0] prinfo;
    bit [31:0] cdw2;
    bit [31:0] cdw3;
    bit [31:0] cdw14;
    bit [31:0] cdw15;
    int pi_fail_block = -1;

    // Fused partner, host buffer of a Compare, and outcomes the test leaves open
    fxn_tb_cmd partner;
    bytes_t compare_image[$];
    bit racing;

    // Versions of each block: the newest at submission and the one a Read returned
    int old_version[$];
    int seen_version[$];

    // Atomic subranges, first and last block of each
    longint unsigned unit_first[$];
    longint unsigned unit_last[$];
    bit [14:0] status;

    // Data and metadata lists of an SGL transfer, null for PRPs
    fxn_tb_sgl_pkg::fxn_tb_sgl_map data_sgl;
    fxn_tb_sgl_pkg::fxn_tb_sgl_map meta_sgl;
    // Fields of commands beyond Read, Write, Compare and Flush
    fxn_tb_cmd_detail detail;

    function string describe();
      return $sformatf("SQ %0d CID %0d (opcode %02h fuse %0d nsid %0d slba %0d nlb %0d)", sqid, cid,
                       opcode, fuse, nsid, slba, nlb);
    endfunction

    function void allow(bit [14:0] status);
      if (!allows(status)) allowed.push_back(status);
    endfunction

    function bit allows(bit [14:0] status);
      foreach (allowed[i]) if (allowed[i] == status) return 1;
      return 0;
    endfunction

    function string allowed_text();
      string text = "";
      foreach (allowed[i]) text = {text, (i > 0) ? " or " : "", status_name(allowed[i])};
      return text;
    endfunction

    // Map a logical buffer offset to a host address
    function addr_t data_address(longint unsigned offset);
      longint unsigned first_offset = prp1 & (PageBytes - 1);
      longint unsigned position = first_offset + offset;
      if (data_sgl != null) return data_sgl.address_of(offset);
      return pages[position/PageBytes] + position % PageBytes;
    endfunction

    // Bytes of a Read that an SGL bit bucket throws away
    function bit data_in_bucket(int unsigned block, int unsigned byte_index);
      longint unsigned stride = extended ? block_bytes + md_bytes : block_bytes;
      if (data_sgl == null) return 0;
      return data_sgl.in_bucket(longint'(block) * stride + byte_index);
    endfunction

    function bit meta_in_bucket(int unsigned block, int unsigned byte_index);
      longint unsigned stride = block_bytes + md_bytes;
      if (extended) return data_sgl != null && data_sgl.in_bucket(longint'(block) * stride + block_bytes + byte_index);
      return meta_sgl != null && meta_sgl.in_bucket(longint'(block) * md_bytes + byte_index);
    endfunction

    // Locate block data and metadata in the host buffer
    function addr_t block_data_address(int unsigned block, int unsigned byte_index);
      longint unsigned stride = extended ? block_bytes + md_bytes : block_bytes;
      return data_address(longint'(block) * stride + byte_index);
    endfunction

    function addr_t block_meta_address(int unsigned block, int unsigned byte_index);
      if (extended) return data_address(longint'(block) * (block_bytes + md_bytes) + block_bytes +
                                        byte_index);
      if (meta_sgl != null) return meta_sgl.address_of(longint'(block) * md_bytes + byte_index);
      return mptr + longint'(block) * md_bytes + byte_index;
    endfunction
  endclass

  // Message seen by the MSI-X sink
  typedef struct {
    addr_t address;
    bit [31:0] data;
    longint unsigned cycle;
  } msix_message_t;

  // Event popped by firmware
  typedef struct {
    int unsigned code;
    int unsigned argument;
  } fw_event_t;

  // Completion as seen in host memory
  typedef struct {
    int cq;
    int unsigned index;
    bit [31:0] dw[4];
    longint unsigned cycle;
  } cqe_t;

  // Shared state of the testbench
  class fxn_tb_env;
    longint unsigned cycle;
    int errors;
    int verbosity;

    // Host memory
    byte_t host_mem[addr_t];
    int host_write_count[addr_t];
    fxn_tb_range host_read_errors[$];
    fxn_tb_range host_write_errors[$];
    fxn_tb_range allowed_writes[$];
    fxn_tb_range allowed_reads[$];
    int host_read_latency;
    int host_write_latency;
    int host_read_jitter;
    int host_ready_percent;
    bit check_host_access;
    bit release_buffers;
    // SQ entries whose fetch read has not yet returned their data, by fetch_key
    int fetch_pending[int];
    addr_t next_free;

    // Media
    bytes_t media_blocks[addr_t];
    bit media_uncorr[addr_t];
    int media_read_latency;
    int media_write_latency;
    int media_ready_percent;
    int media_shortage_bytes;
    int media_drain_delay;
    bit media_drain_keep_reads;
    int media_ns_latency[NamespaceCount];
    int media_fault_ns[$];
    longint unsigned media_fault_lba[$];
    int media_fault_status[$];
    int media_fault_op[$];
    bit media_random_order;

    // Queues and configuration
    fxn_tb_namespace namespaces[NamespaceCount];
    fxn_tb_sq sqs[QueueCount];
    fxn_tb_cq cqs[QueueCount];
    int unsigned slot_quota[TenantCount];
    int unsigned mdts;
    int unsigned fetch_limit = 8;
    bit [63:0] msix_address[VectorCount];
    bit [31:0] msix_data[VectorCount];
    bit msix_masked[VectorCount];
    longint unsigned msix_covered[VectorCount][$];
    int msix_cqes[VectorCount];
    int msix_sent[VectorCount];
    msix_message_t msix_log[$];
    int msix_vector_log[$];
    fw_event_t events[$];

    // Commands
    fxn_tb_cmd outstanding[string];
    fxn_tb_cmd finished[$];
    fxn_tb_cmd write_history[$];
    fxn_tb_cmd commands[int];
    int block_writers[addr_t][$];
    int next_command_id;
    int completions;
    int lost_completions;
    int status_count[bit [14:0]];
    longint unsigned bytes_checked;
    cqe_t cqe_log[$];
    int admin_status[bit [7:0]];
    bit [31:0] admin_dw0[bit [7:0]];
    bit discard_completions;
    fxn_tb_extension extensions[$];

    function new();
      verbosity = 1;
      host_read_latency = 450;
      host_write_latency = 450;
      host_ready_percent = 100;
      check_host_access = 1;
      next_free = 64'h0000_0001_0000_0000;
      media_read_latency = 900;
      media_write_latency = 450;
      media_ready_percent = 100;
      media_shortage_bytes = 0;
      media_random_order = 1;
      mdts = 6;
      // Give every namespace its own 32 lock buckets, as firmware must
      foreach (namespaces[n]) begin
        namespaces[n] = new();
        namespaces[n].bucket_base = 32 * n;
        namespaces[n].bucket_shift = 5;
      end
      foreach (sqs[q]) begin
        sqs[q] = new();
        sqs[q].qid = q;
      end
      foreach (cqs[q]) begin
        cqs[q] = new();
        cqs[q].qid = q;
      end
      foreach (slot_quota[t]) slot_quota[t] = 16;
      foreach (msix_masked[v]) msix_masked[v] = 1;
    endfunction

    // Report a mismatch
    // Set to tell apart the instances of a bench that has several
    string label;

    function void fail(string message);
      errors++;
      $error("[%0d] %s%s", cycle, label, message);
    endfunction

    function void note(string message);
      if (verbosity > 0) $display("[%0d] %s%s", cycle, label, message);
    endfunction

    // Host memory access
    function byte_t host_byte(addr_t address);
      if (host_mem.exists(address)) return host_mem[address];
      return byte_t'((address * 8'h9D) ^ (address >> 8) ^ 8'hA5);
    endfunction

    function void host_write_byte(addr_t address, byte_t value);
      host_mem[address] = value;
    endfunction

    function int fetch_key(int qid, int unsigned entry);
      return qid * 65536 + int'(entry);
    endfunction

    // Drop the PRP buffers of a finished command from the host memory model. The model keeps
    // a byte an entry, and a long random run otherwise fills the simulator's heap.
    function void release_host_buffers(fxn_tb_cmd cmd);
      if (cmd.psdt != 2'b00) return;
      foreach (cmd.pages[i])
      for (addr_t address = cmd.pages[i]; address < cmd.pages[i] + PageBytes; address++)
      host_mem.delete(address);
      foreach (cmd.list_pages[i])
      for (addr_t address = cmd.list_pages[i] & ~addr_t'(PageBytes - 1);
           address < (cmd.list_pages[i] & ~addr_t'(PageBytes - 1)) + PageBytes; address++)
      host_mem.delete(address);
      if (cmd.md_bytes > 0 && !cmd.extended)
      for (addr_t address = cmd.mptr; address < cmd.mptr + longint'(cmd.nlb + 1) * cmd.md_bytes;
           address++)
      host_mem.delete(address);
    endfunction

    function bit [31:0] host_dword(addr_t address);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = host_byte(address + i);
      return value;
    endfunction

    function void host_write_dword(addr_t address, bit [31:0] value);
      for (int i = 0; i < 4; i++) host_mem[address+i] = value[8*i+:8];
    endfunction

    function void host_write_qword(addr_t address, bit [63:0] value);
      for (int i = 0; i < 8; i++) host_mem[address+i] = value[8*i+:8];
    endfunction

    // Allocate pages of host memory
    function addr_t alloc_pages(int unsigned count);
      addr_t address = next_free;
      next_free += longint'(count) * PageBytes + PageBytes * ($urandom_range(0, 3));
      return address;
    endfunction

    function bit in_ranges(ref fxn_tb_range ranges[$], input addr_t first, input addr_t last_excl);
      foreach (ranges[i]) if (ranges[i].low <= first && last_excl <= ranges[i].high) return 1;
      return 0;
    endfunction

    // Consume one hit of an error range
    function bit take_error(ref fxn_tb_range ranges[$], input addr_t first, input addr_t last_excl);
      foreach (ranges[i]) begin
        if (ranges[i].overlaps(first, last_excl) && ranges[i].hits != 0) begin
          if (ranges[i].hits > 0) ranges[i].hits--;
          return 1;
        end
      end
      return 0;
    endfunction

    function void remove_owner(ref fxn_tb_range ranges[$], input int owner);
      for (int i = ranges.size() - 1; i >= 0; i--) if (ranges[i].owner == owner) ranges.delete(i);
    endfunction

    // Media block store
    function addr_t block_key(int unsigned ns, longint unsigned lba);
      return (addr_t'(ns) << 56) | lba;
    endfunction

    function bit block_deallocated(int unsigned ns, longint unsigned lba);
      return !media_blocks.exists(block_key(ns, lba));
    endfunction

    function bytes_t media_block(int unsigned ns, longint unsigned lba);
      bytes_t image;
      int unsigned size = namespaces[ns].block_bytes() + namespaces[ns].md_bytes;
      if (media_blocks.exists(block_key(ns, lba))) return media_blocks[block_key(ns, lba)];
      image = new[size];
      foreach (image[i]) image[i] = 0;
      return image;
    endfunction

    // Fill media blocks with known contents
    function void preload_blocks(int unsigned ns, longint unsigned lba, int unsigned count);
      int unsigned size = namespaces[ns].block_bytes() + namespaces[ns].md_bytes;
      for (int unsigned b = 0; b < count; b++) begin
        bytes_t image = new[size];
        foreach (image[i]) image[i] = byte_t'($urandom);
        media_blocks[block_key(ns, lba + b)] = image;
        block_writers.delete(block_key(ns, lba + b));
      end
    endfunction

    // Fill media blocks with known contents and a valid Type 1 or Type 2 PI
    function void preload_pi_blocks(int unsigned ns, longint unsigned lba, int unsigned count,
                                    bit [15:0] app_tag = 16'h5A3C);
      fxn_tb_namespace space = namespaces[ns];
      preload_blocks(ns, lba, count);
      for (int unsigned b = 0; b < count; b++) begin
        bytes_t image = media_blocks[block_key(ns, lba + b)];
        fxn_tb_pi_ref_pkg::pi_byte_q_t data;
        fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
        fxn_tb_pi_ref_pkg::pi_fields_t fields;
        for (int unsigned i = 0; i < space.block_bytes(); i++) data.push_back(image[i]);
        for (int unsigned i = 0; i < space.md_bytes; i++) meta.push_back(image[space.block_bytes()+i]);
        fields.guard = fxn_tb_pi_ref_pkg::pi_guard(data, meta, space.guard32);
        fields.app_tag = app_tag;
        fields.ref_tag = 80'(lba + b);
        fxn_tb_pi_ref_pkg::pi_pack(meta, fields, space.guard32);
        for (int unsigned i = 0; i < space.md_bytes; i++) image[space.block_bytes()+i] = meta[i];
        media_blocks[block_key(ns, lba + b)] = image;
      end
    endfunction

    function void arm_media_fault(int ns, longint unsigned lba, int status, int op);
      media_fault_op.push_back(op);
      media_fault_ns.push_back(ns);
      media_fault_lba.push_back(lba);
      media_fault_status.push_back(status);
    endfunction

    // Take the fault armed for a media request
    function int take_media_fault(int unsigned ns, longint unsigned slba, int unsigned nlb,
                                  int unsigned op);
      foreach (media_fault_ns[i]) begin
        if (media_fault_ns[i] == ns && media_fault_lba[i] >= slba &&
            media_fault_lba[i] <= slba + nlb && media_fault_op[i] == op) begin
          int status = media_fault_status[i];
          media_fault_ns.delete(i);
          media_fault_lba.delete(i);
          media_fault_status.delete(i);
          media_fault_op.delete(i);
          return status;
        end
      end
      return MediaOk;
    endfunction

    function bit media_fault_armed(int unsigned ns, longint unsigned slba, int unsigned nlb,
                                   int status, int op);
      foreach (media_fault_ns[i])
      if (media_fault_ns[i] == ns && media_fault_lba[i] >= slba &&
          media_fault_lba[i] <= slba + nlb && media_fault_status[i] == status &&
          media_fault_op[i] == op)
        return 1;
      return 0;
    endfunction

    // Find the command a media request belongs to
    function bit media_request_expected(int unsigned op, int unsigned ns, longint unsigned slba,
                                        int unsigned nlb, bit fua, bit limited_retry,
                                        bit deac = 0);
      foreach (extensions[i])
      if (extensions[i].media_request(op, ns, slba, nlb, fua, limited_retry, deac)) return 1;
      if (deac) return 0;
      foreach (outstanding[key]) begin
        fxn_tb_cmd cmd = outstanding[key];
        if (!cmd.validated) continue;
        if (op == MediaFlush && cmd.opcode == OpFlush) begin
          if (cmd.nsid == 32'hFFFF_FFFF) begin
            if (namespaces[ns].valid && namespaces[ns].tenant == sqs[cmd.sqid].tenant) return 1;
          end else if (cmd.ns_index == ns) return 1;
        end
        if ((op == MediaRead && cmd.opcode inside {OpRead, OpCompare}) ||
            (op == MediaWrite && cmd.opcode == OpWrite))
          if (cmd.ns_index == ns && slba >= cmd.slba && slba + nlb <= cmd.slba + cmd.nlb &&
              fua == cmd.fua && limited_retry == cmd.limited_retry)
            return 1;
      end
      return 0;
    endfunction

    function string command_key(int sqid, bit [15:0] cid);
      return $sformatf("%0d.%0d", sqid, cid);
    endfunction

    // Check whether a second fused command pairs with the entry before it
    function bit pairs_with(fxn_tb_cmd first, fxn_tb_cmd second);
      if (first == null || first.partner != null || first.done) return 0;
      if (first.fuse != 2'b01 || first.opcode != OpCompare) return 0;
      if (first.sqid != second.sqid || first.sq_position + 1 != second.sq_position) return 0;
      return second.opcode == OpWrite && first.nsid == second.nsid && first.slba == second.slba &&
          first.nlb == second.nlb;
    endfunction

    // Predict a command from the specification
    function void predict(fxn_tb_cmd cmd);
      fxn_tb_sq sq = sqs[cmd.sqid];
      cmd.validated = 0;
      cmd.allowed.delete();
      cmd.dw0 = 0;
      cmd.partner = null;

      if (cmd.sqid == 0) begin
        cmd.allowed.push_back(admin_status.exists(cmd.opcode) ? 15'(admin_status[cmd.opcode]) :
                                  StSuccess);
        cmd.dw0 = admin_dw0.exists(cmd.opcode) ? admin_dw0[cmd.opcode] : 0;
        return;
      end

      // Fused checks, the first waits for its second
      if (cmd.fuse == 2'b11 || (cmd.fuse == 2'b01 && cmd.opcode != OpCompare)) begin
        cmd.allowed.push_back(StInvalidField);
        return;
      end
      if (cmd.fuse == 2'b01) begin
        cmd.allowed.push_back(StMissingFused);
        return;
      end
      if (cmd.fuse == 2'b10) begin
        fxn_tb_cmd first = sq.last_cmd;
        if (!pairs_with(first, cmd)) begin
          cmd.allowed.push_back(StMissingFused);
          return;
        end
        cmd.partner = first;
        first.partner = cmd;
        first.allowed.delete();
        predict_checks(first);
        predict_checks(cmd);

        // A failed check of one half aborts the other
        if (!first.validated) begin
          cmd.validated = 0;
          cmd.allowed = '{StFailedFused};
        end else if (!cmd.validated) begin
          first.validated = 0;
          first.allowed = '{StFailedFused};
        end
        return;
      end
      predict_checks(cmd);
    endfunction

    // Initial reference tag, CDW2 bits 15:0 and CDW3 above CDW14 with the 32b Guard
    function bit [79:0] initial_ref_of(fxn_tb_namespace space, fxn_tb_cmd cmd);
      if (space.guard32) return {cmd.cdw2[15:0], cmd.cdw3, cmd.cdw14};
      return {48'h0, cmd.cdw14};
    endfunction

    function void set_initial_ref(fxn_tb_namespace space, fxn_tb_cmd cmd, bit [79:0] value);
      cmd.cdw14 = value[31:0];
      if (!space.guard32) return;
      cmd.cdw3 = value[63:32];
      cmd.cdw2 = {16'h0, value[79:64]};
    endfunction

    // PRINFO that decode refuses
    function bit pi_fields_invalid(fxn_tb_namespace space, fxn_tb_cmd cmd);
      bit [79:0] initial_ref = initial_ref_of(space, cmd);
      if (cmd.opcode == OpCompare && cmd.prinfo[3]) return 1;
      if (space.pi_type == 3 && cmd.prinfo[0]) return 1;
      if (space.pi_type == 1 && cmd.prinfo[0]) begin
        if (space.guard32) return initial_ref != 80'(cmd.slba);
        return initial_ref[31:0] != cmd.slba[31:0];
      end
      return 0;
    endfunction

    // Protection settings of one block of a command
    function fxn_pkg::pi_ctl_t pi_control(fxn_tb_cmd cmd, int unsigned block, bit write_path);
      fxn_tb_namespace space = namespaces[cmd.ns_index];
      fxn_pkg::pi_ctl_t ctl = '0;
      bit [79:0] initial_ref = initial_ref_of(space, cmd);
      ctl.mode = fxn_pkg::PI_PASS;
      if (space.pi_type == 0) return ctl;
      ctl.mode = (write_path && cmd.prinfo[3]) ? fxn_pkg::PI_INSERT : fxn_pkg::PI_CHECK;
      ctl.chk_guard = cmd.prinfo[2];
      ctl.chk_app = cmd.prinfo[1];
      ctl.chk_ref = cmd.prinfo[0];
      ctl.pi_type = 2'(space.pi_type);
      ctl.guard32 = space.guard32;
      ctl.lba_4k = space.lba4k;
      ctl.md_bytes = 7'(space.md_bytes);
      ctl.app_tag = cmd.cdw15[15:0];
      ctl.app_mask = cmd.cdw15[31:16];
      if (space.pi_type == 1) ctl.ref_tag = 80'(cmd.slba + block);
      else if (space.pi_type == 2) ctl.ref_tag = initial_ref + 80'(block);
      else ctl.ref_tag = initial_ref;
      return ctl;
    endfunction

    // Run one media-format block through the protection model
    function bit [14:0] pi_block(fxn_tb_cmd cmd, int unsigned block, ref bytes_t image, input bit write_path);
      fxn_tb_pi_ref_pkg::pi_byte_q_t data;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta_out;
      fxn_pkg::pi_err_t errors;
      fxn_pkg::pi_ctl_t ctl = pi_control(cmd, block, write_path);
      if (ctl.mode == fxn_pkg::PI_PASS) return StSuccess;
      for (int unsigned i = 0; i < cmd.block_bytes; i++) data.push_back(image[i]);
      for (int unsigned i = 0; i < cmd.media_md; i++) meta.push_back(image[cmd.block_bytes+i]);
      errors = fxn_tb_pi_ref_pkg::pi_ref_block(data, meta, ctl, meta_out);
      for (int unsigned i = 0; i < cmd.media_md; i++) image[cmd.block_bytes+i] = meta_out[i];
      if (errors.guard) return StGuardCheck;
      if (errors.app) return StAppTagCheck;
      if (errors.ref_tag) return StRefTagCheck;
      return StSuccess;
    endfunction

    // Place a PI in the host metadata of one block, with a wrong Guard when asked
    function void host_set_pi(fxn_tb_cmd cmd, int unsigned block, bit [15:0] app_tag,
                              bit [79:0] ref_tag, bit bad_guard = 0);
      fxn_tb_namespace space = namespaces[cmd.nsid-1];
      fxn_tb_pi_ref_pkg::pi_byte_q_t data;
      fxn_tb_pi_ref_pkg::pi_byte_q_t meta;
      fxn_tb_pi_ref_pkg::pi_fields_t fields;
      for (int unsigned i = 0; i < cmd.block_bytes; i++) data.push_back(host_byte(cmd.block_data_address(block, i)));
      for (int unsigned i = 0; i < cmd.md_bytes; i++) meta.push_back(host_byte(cmd.block_meta_address(block, i)));
      fields.guard = fxn_tb_pi_ref_pkg::pi_guard(data, meta, space.guard32) ^ 32'(bad_guard);
      fields.app_tag = app_tag;
      fields.ref_tag = ref_tag;
      fxn_tb_pi_ref_pkg::pi_pack(meta, fields, space.guard32);
      for (int unsigned i = 0; i < cmd.md_bytes; i++) host_write_byte(cmd.block_meta_address(block, i), meta[i]);
    endfunction

    // Give every block of a command the PI that its own fields expect
    function void host_valid_pi(fxn_tb_cmd cmd);
      fxn_tb_namespace space = namespaces[cmd.nsid-1];
      bit [79:0] initial_ref = initial_ref_of(space, cmd);
      for (int unsigned b = 0; b <= cmd.nlb; b++)
      host_set_pi(cmd, b, cmd.cdw15[15:0], (space.pi_type == 1) ? 80'(cmd.slba + b) : initial_ref + 80'(b));
    endfunction

    // Predict the protection checks of a command against the blocks it will see
    function void predict_protection(fxn_tb_cmd cmd);
      cmd.pi_fail_block = -1;
      if (!cmd.validated || namespaces[cmd.ns_index].pi_type == 0) return;
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bit [14:0] status;
        bytes_t image;
        if (cmd.opcode == OpWrite) begin
          if (cmd.prinfo[3]) continue;
          image = cmd.write_image[b];
        end else begin
          // Deallocated and uncorrectable blocks report their media status unchecked
          if (cmd.old_dealloc[b] || media_uncorr.exists(block_key(cmd.ns_index, cmd.slba + b))) continue;
          image = cmd.old_image[b];
        end
        status = pi_block(cmd, b, image, 0);
        if (status != StSuccess) begin
          if (cmd.pi_fail_block < 0) cmd.pi_fail_block = b;
          foreach (cmd.allowed[i]) if (cmd.allowed[i] == StSuccess) cmd.allowed.delete(i);
          cmd.allow(status);
          if (!cmd.racing) break;
        end
      end
    endfunction

    // Decode checks and data-phase outcome of one command
    function void predict_checks(fxn_tb_cmd cmd);
      fxn_tb_namespace ns;
      fxn_tb_sq sq = sqs[cmd.sqid];
      longint unsigned transfer;
      bit ns_ok;
      cmd.validated = 0;
      foreach (extensions[i]) if (extensions[i].predict_checks(cmd)) return;
      if (!(cmd.opcode inside {OpFlush, OpWrite, OpRead, OpCompare})) begin
        cmd.allowed.push_back(StInvalidOpcode);
        return;
      end

      // Namespace checks
      ns_ok = cmd.nsid >= 1 && cmd.nsid <= NamespaceCount;
      if (ns_ok) begin
        ns = namespaces[cmd.nsid-1];
        ns_ok = ns.valid && ns.tenant == sq.tenant;
      end
      if (cmd.opcode == OpFlush && cmd.nsid == 32'hFFFF_FFFF) begin
        ns_ok = 1;
        ns = null;
      end
      if (!ns_ok) begin
        cmd.allowed.push_back(StInvalidNamespace);
        return;
      end
      if (ns != null && !ns.usable()) begin
        cmd.allowed.push_back(StInvalidNamespace);
        return;
      end
      if (cmd.dw[0][15:14] == 2'b11) begin
        cmd.allowed.push_back(StInvalidField);
        return;
      end
      if (ns != null && ns.pi_type != 0 && cmd.opcode != OpFlush && pi_fields_invalid(ns, cmd)) begin
        cmd.allowed.push_back(StInvalidPi);
        return;
      end

      if (cmd.opcode == OpFlush) begin
        cmd.ns_index = (ns == null) ? 0 : cmd.nsid - 1;
        cmd.validated = 1;
        cmd.allowed.push_back(StSuccess);
        return;
      end

      // Range, size and pointer checks
      cmd.ns_index = cmd.nsid - 1;
      cmd.block_bytes = ns.block_bytes();
      cmd.md_bytes = host_md_bytes(ns, cmd);
      cmd.media_md = ns.md_bytes;
      cmd.extended = ns.extended;
      cmd.dulbe = ns.dulbe;
      cmd.read_pattern = ns.read_pattern;
      if (cmd.slba + cmd.nlb + 1 > ns.nsze || cmd.slba + cmd.nlb + 1 < cmd.slba) begin
        cmd.allowed.push_back(StLbaRange);
        return;
      end
      transfer = longint'(cmd.nlb + 1) * (ns.block_bytes() + (ns.extended ? cmd.md_bytes : 0));
      cmd.data_length = transfer;
      if (transfer > (longint'(4096) << mdts)) begin
        cmd.allowed.push_back(StInvalidField);
        return;
      end
      if (cmd.psdt == 2'b00 && cmd.prp1[1:0] != 0) begin
        cmd.allowed.push_back(StPrpOffset);
        return;
      end
      if (cmd.md_bytes > 0 && !ns.extended && cmd.psdt == 2'b10 && cmd.mptr[2:0] != 0) begin
        cmd.allowed.push_back(StInvalidField);
        return;
      end
      if (cmd.md_bytes > 0 && !ns.extended && cmd.mptr[1:0] != 0) begin
        cmd.allowed.push_back(StInvalidField);
        return;
      end
      cmd.validated = 1;
      walk_prps(cmd);
    endfunction

    // Build the page list, and predict data-phase errors
    function void walk_prps(fxn_tb_cmd cmd);
      longint unsigned first_offset = cmd.prp1 & (PageBytes - 1);
      longint unsigned page_count = (first_offset + cmd.data_length + PageBytes - 1) / PageBytes;
      bit prp_error = 0;
      bit host_error = 0;
      bit media_error = 0;
      bit [14:0] sgl_status = StSuccess;
      cmd.pages.delete();
      cmd.list_pages.delete();
      cmd.data_sgl = null;
      cmd.meta_sgl = null;
      if (cmd.psdt != 2'b00) begin
        sgl_status = walk_sgl(cmd);
        if (sgl_status != StSuccess) cmd.allow(sgl_status);
        else host_error = sgl_host_error(cmd);
      end else begin
        cmd.pages.push_back(cmd.prp1 & ~(PageBytes - 1));
        if (page_count == 2) begin
          if (cmd.prp2[11:0] != 0) prp_error = 1;
          cmd.pages.push_back(cmd.prp2);
        end else if (page_count > 2) begin
          addr_t list = cmd.prp2;
          longint unsigned needed = page_count - 1;
          if (list[2:0] != 0) prp_error = 1;
          while (needed > 0 && !prp_error) begin
            longint unsigned room = (PageBytes - (list & (PageBytes - 1))) / 8;
            cmd.list_pages.push_back(list);
            for (longint unsigned i = 0; i < room && needed > 0; i++) begin
              addr_t entry = {host_dword(list + 8 * i + 4), host_dword(list + 8 * i)};
              if (needed > 1 && i == room - 1) begin
                list = entry;
                if (list[2:0] != 0) prp_error = 1;
                break;
              end
              if (entry[11:0] != 0) prp_error = 1;
              cmd.pages.push_back(entry);
              needed--;
            end
          end
        end

        // Host error ranges on this command
        if (!prp_error) begin
          foreach (cmd.pages[i]) begin
            addr_t low = (i == 0) ? cmd.prp1 : cmd.pages[i];
            addr_t high = cmd.pages[i] + PageBytes;
            if (cmd.opcode inside {OpWrite, OpCompare} && overlaps_any(host_read_errors, low, high, cmd, 0))
              host_error = 1;
            if (cmd.opcode == OpRead && overlaps_any(host_write_errors, low, high, cmd, 0))
              host_error = 1;
          end
          if (cmd.md_bytes > 0 && !cmd.extended) begin
            addr_t low = cmd.mptr;
            addr_t high = cmd.mptr + longint'(cmd.nlb + 1) * cmd.md_bytes;
            if (cmd.opcode inside {OpWrite, OpCompare} && overlaps_any(host_read_errors, low, high, cmd, 1))
              host_error = 1;
            if (cmd.opcode == OpRead && overlaps_any(host_write_errors, low, high, cmd, 1))
              host_error = 1;
          end
          foreach (cmd.list_pages[i])
          if (overlaps_any(
                  host_read_errors,
                  cmd.list_pages[i],
                  (cmd.list_pages[i] & ~(PageBytes - 1)) + PageBytes,
                  cmd,
                  1
              ))
            host_error = 1;
        end
      end

      // Media outcome
      if (cmd.opcode == OpWrite) begin
        if (media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaWriteFault, MediaWrite)) begin
          cmd.allow(StWriteFault);
          media_error = 1;
        end
        if (media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaInternal, MediaWrite) ||
            media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaAborted, MediaWrite)) begin
          cmd.allow(StInternal);
          media_error = 1;
        end
      end
      if (cmd.opcode inside {OpRead, OpCompare}) begin
        if (media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaUnrecoveredRead, MediaRead)) begin
          cmd.allow(StUnrecoveredRead);
          media_error = 1;
        end
        if (media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaInternal, MediaRead) ||
            media_fault_armed(cmd.ns_index, cmd.slba, cmd.nlb, MediaAborted, MediaRead)) begin
          cmd.allow(StInternal);
          media_error = 1;
        end
        for (int unsigned b = 0; b <= cmd.nlb; b++) begin
          addr_t key = block_key(cmd.ns_index, cmd.slba + b);
          if (media_uncorr.exists(key)) begin
            cmd.allow(StUnrecoveredRead);
            media_error = 1;
          end else if (!media_blocks.exists(key) && cmd.dulbe) begin
            cmd.allow(StDeallocated);
            media_error = 1;
          end
        end
      end
      if (prp_error) cmd.allow(StPrpOffset);
      if (host_error) cmd.allow(StDataTransfer);
      if (!prp_error && !host_error && !media_error && sgl_status == StSuccess) cmd.allow(StSuccess);
    endfunction

    // Check the beats of a transfer that lie in [low, high) against error ranges
    function bit overlaps_any(ref fxn_tb_range ranges[$], input addr_t low, input addr_t high,
                              input fxn_tb_cmd cmd, input bit metadata);
      foreach (ranges[i]) begin
        if (ranges[i].hits == 0) continue;
        if (metadata) begin
          if (ranges[i].overlaps(low & ~addr_t'(63), (high + 63) & ~addr_t'(63))) return 1;
          continue;
        end
        for (longint unsigned offset = 0; offset < cmd.data_length; ) begin
          addr_t address = cmd.data_address(offset);
          longint unsigned chunk = PageBytes - (address & (PageBytes - 1));
          addr_t first;
          addr_t last_excl;
          if (chunk > cmd.data_length - offset) chunk = cmd.data_length - offset;
          first = address & ~addr_t'(63);
          last_excl = (address + chunk + 63) & ~addr_t'(63);
          if (first < low) first = low & ~addr_t'(63);
          if (last_excl > high) last_excl = high;
          if (first < last_excl && ranges[i].overlaps(first, last_excl)) return 1;
          offset += chunk;
        end
      end
      return 0;
    endfunction

    // Open the host ranges a command may touch
    function void open_ranges(fxn_tb_cmd cmd);
      foreach (extensions[i]) if (extensions[i].open_ranges(cmd)) return;
      if (!cmd.validated || cmd.opcode == OpFlush) return;
      if (cmd.psdt != 2'b00) begin
        open_sgl_ranges(cmd);
        return;
      end
      for (longint unsigned offset = 0; offset < cmd.data_length; ) begin
        addr_t address = cmd.data_address(offset);
        longint unsigned chunk = PageBytes - (address & (PageBytes - 1));
        if (chunk > cmd.data_length - offset) chunk = cmd.data_length - offset;
        if (cmd.opcode == OpRead) allowed_writes.push_back(make_range(address, address + chunk, cmd.id));
        else allowed_reads.push_back(make_range(address, address + chunk, cmd.id));
        offset += chunk;
      end
      if (cmd.md_bytes > 0 && !cmd.extended) begin
        addr_t high = cmd.mptr + longint'(cmd.nlb + 1) * cmd.md_bytes;
        if (cmd.opcode == OpRead) allowed_writes.push_back(make_range(cmd.mptr, high, cmd.id));
        else allowed_reads.push_back(make_range(cmd.mptr, high, cmd.id));
      end
      foreach (cmd.list_pages[i])
      allowed_reads.push_back(make_range(cmd.list_pages[i] & ~addr_t'(7),
                                  (cmd.list_pages[i] & ~(PageBytes - 1)) + PageBytes, cmd.id));
    endfunction

    // Metadata bytes per block in the host buffer, none when PRACT inserts or strips the PI
    function int unsigned host_md_bytes(fxn_tb_namespace space, fxn_tb_cmd cmd);
      if (space.pi_type != 0 && cmd.prinfo[3] && space.md_bytes == space.pi_bytes()) return 0;
      return space.md_bytes;
    endfunction

    // Block as the host buffer holds it, data then host metadata
    function bytes_t host_block(fxn_tb_cmd cmd, int unsigned block);
      bytes_t image = new[cmd.block_bytes + cmd.md_bytes];
      for (int unsigned i = 0; i < cmd.block_bytes; i++) image[i] = host_byte(cmd.block_data_address(block, i));
      for (int unsigned i = 0; i < cmd.md_bytes; i++)
      image[cmd.block_bytes+i] = host_byte(cmd.block_meta_address(block, i));
      return image;
    endfunction

    // Media image that a Write of one host block leaves
    function bytes_t media_image_of_write(fxn_tb_cmd cmd, int unsigned block, bytes_t host);
      bytes_t image = new[cmd.block_bytes + cmd.media_md];
      bit [14:0] status;
      foreach (image[i]) image[i] = (i < host.size()) ? host[i] : 8'h00;
      if (cmd.prinfo[3]) status = pi_block(cmd, block, image, 1);
      return image;
    endfunction

    // Capture the data a Write will send and the blocks a command may see
    function void snapshot(fxn_tb_cmd cmd);
      cmd.write_image.delete();
      cmd.old_image.delete();
      cmd.old_dealloc.delete();
      cmd.old_version.delete();
      cmd.compare_image.delete();
      foreach (extensions[i]) if (extensions[i].snapshot(cmd)) return;
      if (!cmd.validated || cmd.opcode == OpFlush) return;
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        addr_t key = block_key(cmd.ns_index, cmd.slba + b);
        cmd.old_image.push_back(media_block(cmd.ns_index, cmd.slba + b));
        cmd.old_dealloc.push_back(block_deallocated(cmd.ns_index, cmd.slba + b));
        cmd.old_version.push_back(block_writers.exists(key) ? block_writers[key].size() - 1 : -1);
        if (cmd.opcode == OpWrite)
          cmd.write_image.push_back(media_image_of_write(cmd, b, host_block(cmd, b)));
        if (cmd.opcode == OpCompare) cmd.compare_image.push_back(host_block(cmd, b));
      end
      if (cmd.opcode == OpWrite) write_history.push_back(cmd);
      plan_units(cmd);
      predict_protection(cmd);
    endfunction

    // Split a Write into its atomic subranges
    function void plan_units(fxn_tb_cmd cmd);
      fxn_tb_namespace space = namespaces[cmd.ns_index];
      bit fused = cmd.partner != null;
      longint unsigned limit = fused ? space.acwu : space.awun;
      longint unsigned first = cmd.slba;
      longint unsigned last = cmd.slba + cmd.nlb;
      cmd.unit_first.delete();
      cmd.unit_last.delete();
      if (!cmd.validated || cmd.opcode != OpWrite) return;
      if (space.boundary_en && space.unit_of(first) != space.unit_of(last)) begin
        // Only Multiple Atomicity Mode keeps a guarantee across a boundary, and never for a fused pair
        if (!space.mam || fused) return;
        while (first <= last) begin
          longint unsigned unit_end = longint'(space.nabo) +
              ((space.unit_of(first) + 1) <<< space.granule_shift) - 1;
          if (unit_end > last) unit_end = last;
          if (unit_end - first <= limit) begin
            cmd.unit_first.push_back(first);
            cmd.unit_last.push_back(unit_end);
          end
          first = unit_end + 1;
        end
        return;
      end
      // A Write past one granule or 64 KiB is split like any other command
      if (cmd.nlb <= limit && cmd.nlb < (longint'(1) << space.granule_shift) &&
          longint'(cmd.nlb + 1) * cmd.block_bytes <= 65536) begin
        cmd.unit_first.push_back(first);
        cmd.unit_last.push_back(last);
      end
    endfunction

    function bit same_bytes(bytes_t left, bytes_t right);
      if (left.size() != right.size()) return 0;
      foreach (left[i]) if (left[i] != right[i]) return 0;
      return 1;
    endfunction

    // Block as the host sees it after a Read
    function bytes_t host_view(fxn_tb_cmd cmd, bytes_t image, bit deallocated);
      bytes_t view = new[cmd.block_bytes + cmd.md_bytes];
      foreach (view[i])
      if (!deallocated) view[i] = image[i];
      else view[i] = (i < cmd.block_bytes) ? cmd.read_pattern[8*(i%4)+:8] : 8'h00;
      return view;
    endfunction

    // Compare one media block with the host buffer, leaving out the PI bytes
    function bit compare_equal(fxn_tb_cmd cmd, int unsigned block, bytes_t image, bit deallocated);
      bytes_t view = host_view(cmd, image, deallocated);
      int unsigned compared = cmd.block_bytes + cmd.md_bytes - namespaces[cmd.ns_index].pi_bytes();
      for (int unsigned i = 0; i < compared; i++)
      if (view[i] != cmd.compare_image[block][i] && sgl_byte_known(cmd, block, i)) return 0;
      return 1;
    endfunction

    // Settle the outcome of a Compare once its host buffer is known
    function void predict_compare(fxn_tb_cmd cmd);
      bit all_equal = 1;
      if (!cmd.validated) return;
      for (int unsigned b = 0; b <= cmd.nlb; b++)
      if (!compare_equal(cmd, b, cmd.old_image[b], cmd.old_dealloc[b])) all_equal = 0;
      if (cmd.racing) begin
        if (cmd.allows(StSuccess)) cmd.allow(StCompareFailure);
        return;
      end
      if (!all_equal) begin
        foreach (cmd.allowed[i]) if (cmd.allowed[i] == StSuccess) cmd.allowed.delete(i);
        cmd.allow(StCompareFailure);
      end
    endfunction

    // Outcome of a fused Compare-and-Write pair
    function void predict_pair(fxn_tb_cmd first, fxn_tb_cmd second);
      predict_compare(first);
      if (!first.allows(StSuccess)) begin
        foreach (second.allowed[i]) if (second.allowed[i] == StSuccess) second.allowed.delete(i);
      end
      foreach (first.allowed[i]) if (first.allowed[i] != StSuccess) second.allow(StFailedFused);
    endfunction

    // A pair longer than the atomic compare and write unit fails as a whole
    function void check_pair_size(fxn_tb_cmd first, fxn_tb_cmd second);
      fxn_tb_namespace space = namespaces[second.ns_index];
      longint unsigned granule = longint'(1) << space.granule_shift;
      longint unsigned offset = (longint'(second.slba[31:0]) - longint'(space.nabo)) & (granule - 1);
      if (!first.validated || !second.validated) return;
      if (second.nlb <= space.acwu && offset + second.nlb + 1 <= 2 * granule) return;
      first.validated = 0;
      second.validated = 0;
      first.allowed = '{CawTooLargeFirst};
      second.allowed = '{CawTooLargeSecond};
    endfunction

    // Images that other Writes, alive at the same time, may have left in a block
    function void racing_images(fxn_tb_cmd cmd, longint unsigned lba, ref bytes_t images[$]);
      foreach (write_history[w]) begin
        fxn_tb_cmd other = write_history[w];
        if (other == cmd || other.ns_index != cmd.ns_index) continue;
        if (lba < other.slba || lba > other.slba + other.nlb) continue;
        if (other.submit_cycle > cycle) continue;
        if (other.done && other.done_cycle < cmd.submit_cycle) continue;
        images.push_back(other.write_image[lba-other.slba]);
      end
    endfunction

    // Images of a block that a Read or Compare may find: the one at its submission, then those
    // of Writes alive beside it that did not fail
    function void block_candidates(fxn_tb_cmd cmd, int unsigned block, ref bytes_t images[$], ref bit deallocated[$]);
      longint unsigned lba = cmd.slba + block;
      images.push_back(cmd.old_image[block]);
      deallocated.push_back(cmd.old_dealloc[block]);
      foreach (write_history[w]) begin
        fxn_tb_cmd other = write_history[w];
        if (other == cmd || other.ns_index != cmd.ns_index || !other.validated) continue;
        if (lba < other.slba || lba > other.slba + other.nlb) continue;
        if (other.submit_cycle > cycle) continue;
        if (other.done && (other.done_cycle < cmd.submit_cycle || other.status != StSuccess)) continue;
        images.push_back(other.write_image[lba-other.slba]);
        deallocated.push_back(0);
      end
    endfunction

    // Status of a Read or Compare whose order with overlapping Writes is free
    // Each block is seen old or as one of the racing Writes left it, and the first failing block
    // gives the status. A status is allowed when some block can end with it while every block
    // before it can pass. Only commands that a Write overlapped are widened this way.
    function bit racing_status_allowed(fxn_tb_cmd cmd, bit [14:0] status);
      bit raced = 0;
      bit earlier_pass = 1;
      bit compare_fail = 0;
      if (!cmd.validated || cmd.fuse != 0 || !(cmd.opcode inside {OpRead, OpCompare})) return 0;
      if (cmd.old_image.size() <= cmd.nlb) return 0;
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        bytes_t images[$];
        bit deallocated[$];
        bit pass = 0;
        bit fails_with = 0;
        bit unreadable = media_uncorr.exists(block_key(cmd.ns_index, cmd.slba + b));
        block_candidates(cmd, b, images, deallocated);
        if (images.size() > 1) raced = 1;
        foreach (images[i]) begin
          bit [14:0] block_status = StSuccess;
          if (!deallocated[i] && !unreadable) begin
            bytes_t copy = new[images[i].size()](images[i]);
            block_status = pi_block(cmd, b, copy, 0);
          end
          if (block_status == status && status != StSuccess) fails_with = 1;
          if (block_status == StSuccess) begin
            if (cmd.opcode == OpCompare && !compare_equal(cmd, b, images[i], deallocated[i])) compare_fail = 1;
            else pass = 1;
          end
        end
        if (earlier_pass && fails_with && raced) return 1;
        if (!pass) earlier_pass = 0;
      end
      if (!raced) return 0;
      if (status == StSuccess) return earlier_pass;
      return status == StCompareFailure && cmd.opcode == OpCompare && compare_fail;
    endfunction

    // Name the Write whose image the media just took for a block
    function void record_block_write(int unsigned ns, longint unsigned lba, bytes_t image);
      addr_t key = block_key(ns, lba);
      int writer = -2;
      foreach (outstanding[k]) begin
        fxn_tb_cmd cmd = outstanding[k];
        if (!cmd.validated || cmd.opcode != OpWrite || cmd.ns_index != ns) continue;
        if (lba < cmd.slba || lba > cmd.slba + cmd.nlb) continue;
        if (same_bytes(image, cmd.write_image[lba-cmd.slba])) begin
          writer = cmd.id;
          break;
        end
      end
      block_writers[key].push_back(writer);
    endfunction

    // Version of a block that a Read returned, -3 when none fits
    function int find_version(fxn_tb_cmd cmd, int unsigned block, bytes_t seen);
      addr_t key = block_key(cmd.ns_index, cmd.slba + block);
      int count = block_writers.exists(key) ? block_writers[key].size() : 0;
      for (int position = count - 1; position > cmd.old_version[block]; position--) begin
        int writer = block_writers[key][position];
        fxn_tb_cmd other;
        if (writer < 0 || !commands.exists(writer)) continue;
        other = commands[writer];
        if (same_bytes(seen, host_view(cmd, other.write_image[cmd.slba+block-other.slba], 0)))
          return position;
      end
      if (same_bytes(seen, host_view(cmd, cmd.old_image[block], cmd.old_dealloc[block])))
        return cmd.old_version[block];
      return -3;
    endfunction

    // Check side effects once a command completes
    function void check_effects(fxn_tb_cmd cmd, bit [14:0] status);
      foreach (extensions[i]) if (extensions[i].check_effects(cmd, status)) return;
      if (!cmd.validated || cmd.opcode == OpFlush) return;
      if (cmd.partner != null && cmd.partner.done) begin
        fxn_tb_cmd first = (cmd.opcode == OpCompare) ? cmd : cmd.partner;
        fxn_tb_cmd second = (cmd.opcode == OpCompare) ? cmd.partner : cmd;
        // A first half that ended with Missing Fused Command never paired, so its Write was
        // checked on its own, as when an SQ delete ends the held first before the Write arrives.
        // A pair stopped as one command ends with SQ Deletion in both halves.
        bit both_stopped = first.status == StAbortSqDeletion && second.status == StAbortSqDeletion;
        if (first.status != StMissingFused && !both_stopped &&
            (first.status == StSuccess) != (second.status != StFailedFused))
          fail($sformatf("%s ended with %s, but its Write %s ended with %s", first.describe(),
                         status_name(first.status), second.describe(), status_name(second.status)));
      end
      if (cmd.opcode == OpCompare) return;
      if (cmd.opcode == OpWrite) begin
        for (int unsigned b = 0; b <= cmd.nlb; b++) begin
          bytes_t now = media_block(cmd.ns_index, cmd.slba + b);
          bytes_t others[$];
          bit is_new = same_bytes(now, cmd.write_image[b]) &&
              !block_deallocated(cmd.ns_index, cmd.slba + b);
          bit is_old = same_bytes(now, cmd.old_image[b]);
          bit is_other = 0;
          racing_images(cmd, cmd.slba + b, others);
          foreach (others[o]) if (same_bytes(now, others[o])) is_other = 1;
          foreach (extensions[i]) if (extensions[i].block_excused(cmd, cmd.slba + b)) is_other = 1;
          bytes_checked += now.size();
          if (status == StSuccess && !is_new && !is_other)
            fail($sformatf("%s: media block %0d of namespace %0d does not hold the written data",
                           cmd.describe(), cmd.slba + b, cmd.ns_index + 1));
          else if (status != StSuccess && !is_new && !is_old && !is_other)
            fail($sformatf("%s: failed Write left block %0d holding neither old nor new data",
                           cmd.describe(), cmd.slba + b));
          else if (status inside {StGuardCheck, StAppTagCheck, StRefTagCheck} &&
                   b == cmd.pi_fail_block && is_new && !is_old)
            fail($sformatf("%s: block %0d failed its protection check but the media took it",
                           cmd.describe(), cmd.slba + b));
        end
      end else if (status == StSuccess) begin
        int mismatches = 0;
        cmd.seen_version.delete();
        for (int unsigned b = 0; b <= cmd.nlb; b++) begin
          bytes_t expected = host_view(cmd, media_block(cmd.ns_index, cmd.slba + b),
                                       block_deallocated(cmd.ns_index, cmd.slba + b));
          bytes_t seen = seen_block(cmd, b, expected);
          bytes_t others[$];
          bit match = 0;
          int version = find_version(cmd, b, seen);
          cmd.seen_version.push_back(version);
          bytes_checked += seen.size();
          match = version != -3 || same_bytes(seen, expected);
          foreach (extensions[i]) if (extensions[i].block_excused(cmd, cmd.slba + b)) match = 1;
          if (!match) begin
            racing_images(cmd, cmd.slba + b, others);
            foreach (others[o]) if (same_bytes(seen, host_view(cmd, others[o], 0))) match = 1;
          end
          if (!match && mismatches < 4) begin
            foreach (seen[i]) begin
              if (seen[i] != expected[i]) begin
                addr_t address = (i < cmd.block_bytes) ? cmd.block_data_address(b, i) :
                    cmd.block_meta_address(b, i - cmd.block_bytes);
                fail($sformatf("%s: host byte %0h (block %0d, byte %0d) expected %02h, seen %02h",
                               cmd.describe(), address, b, i, expected[i], seen[i]));
                break;
              end
            end
            mismatches++;
          end
        end
      end
    endfunction

    // Position of a Write in the history of a block, -1 when it never landed there
    function int writer_position(addr_t key, int id);
      if (!block_writers.exists(key)) return -1;
      for (int position = block_writers[key].size() - 1; position >= 0; position--)
      if (block_writers[key][position] == id) return position;
      return -1;
    endfunction

    // An atomic Write against another command alive at the same time
    function void check_atomic_pair(fxn_tb_cmd writer, fxn_tb_cmd other);
      longint unsigned other_last = other.slba + other.nlb;
      if (other == writer || other.ns_index != writer.ns_index || !other.validated) return;
      if (other.status != StSuccess || !(other.opcode inside {OpWrite, OpRead})) return;
      if (other.opcode == OpRead && other.seen_version.size() != other.nlb + 1) return;
      foreach (writer.unit_first[u]) begin
        longint unsigned first = (writer.unit_first[u] > other.slba) ? writer.unit_first[u] : other.slba;
        longint unsigned last = (writer.unit_last[u] < other_last) ? writer.unit_last[u] : other_last;
        int newer = 0;
        int older = 0;
        for (longint unsigned lba = first; lba <= last && first <= last; lba++) begin
          addr_t key = block_key(writer.ns_index, lba);
          int writer_at = writer_position(key, writer.id);
          int other_at;
          if (writer_at < 0) continue;
          if (other.opcode == OpWrite) other_at = writer_position(key, other.id);
          else other_at = other.seen_version[lba-other.slba];
          if (other_at == -3 || (other.opcode == OpWrite && other_at < 0)) continue;
          if (other_at >= writer_at) newer++;
          else older++;
        end
        if (newer > 0 && older > 0) begin
          if (other.opcode == OpRead)
            fail($sformatf("%s returned part of atomic %s: of blocks %0d to %0d, %0d new and %0d old",
                           other.describe(), writer.describe(), first, last, newer, older));
          else
            fail($sformatf("atomic %s and %s interleave in blocks %0d to %0d (%0d blocks one way, %0d the other)",
                           writer.describe(), other.describe(), first, last, newer, older));
        end
      end
    endfunction

    // A Compare-and-Write that wrote must have compared against the version it replaced
    function void check_fused_write(fxn_tb_cmd second);
      fxn_tb_cmd first = second.partner;
      for (int unsigned b = 0; b <= second.nlb; b++) begin
        addr_t key = block_key(second.ns_index, second.slba + b);
        int position = writer_position(key, second.id);
        bytes_t replaced;
        bit deallocated = 0;
        if (second.status != StSuccess) begin
          if (position >= 0)
            fail($sformatf("%s ended with %s but wrote block %0d", second.describe(),
                           status_name(second.status), second.slba + b));
          continue;
        end
        if (position < 0) continue;
        if (position - 1 == first.old_version[b] || position == 0) begin
          replaced = first.old_image[b];
          deallocated = first.old_dealloc[b];
        end else if (block_writers[key][position-1] >= 0) begin
          fxn_tb_cmd earlier = commands[block_writers[key][position-1]];
          replaced = earlier.write_image[second.slba+b-earlier.slba];
        end else continue;
        if (!compare_equal(first, b, replaced, deallocated))
          fail($sformatf("%s wrote block %0d over data that its Compare does not match",
                         second.describe(), second.slba + b));
      end
    endfunction

    // Atomicity of every finished Write against commands alive alongside it
    function void check_atomicity();
      int checked = 0;
      foreach (commands[id]) begin
        fxn_tb_cmd cmd = commands[id];
        if (!cmd.done || !cmd.validated) continue;
        if (cmd.opcode == OpWrite && cmd.partner != null) check_fused_write(cmd);
        for (int later = id + 1; commands.exists(later); later++) begin
          fxn_tb_cmd other = commands[later];
          if (other.submit_cycle > cmd.done_cycle) break;
          if (!other.done) continue;
          if (cmd.status == StSuccess && cmd.unit_first.size() > 0) check_atomic_pair(cmd, other);
          if (other.status == StSuccess && other.unit_first.size() > 0) check_atomic_pair(other, cmd);
          checked++;
        end
      end
      note($sformatf("atomicity checked over %0d pairs of commands alive together", checked));
    endfunction

    `include "fxn_tb_sgl_model.svh"
    `include "fxn_tb_cover.svh"

    // Register a submitted command
    function void add_command(fxn_tb_cmd cmd);
      string key = command_key(cmd.sqid, cmd.cid);
      if (outstanding.exists(key)) fail($sformatf("testbench reused CID %0d on SQ %0d", cmd.cid, cmd.sqid));
      cmd.id = next_command_id++;
      cmd.submit_cycle = cycle;
      outstanding[key] = cmd;
      commands[cmd.id] = cmd;
      if (cmd.partner != null) check_pair_size(cmd.partner, cmd);
      open_ranges(cmd);
      snapshot(cmd);
      if (cmd.partner != null) begin
        open_ranges(cmd.partner);
        snapshot(cmd.partner);
        if (cmd.validated) predict_pair(cmd.partner, cmd);
      end else if (cmd.opcode == OpCompare) predict_compare(cmd);
    endfunction

    // Account for a CQE whose write got an error response
    function void completion_lost(int cqid, int unsigned index, bit [31:0] dw[4]);
      fxn_tb_cq cq = cqs[cqid];
      string key = command_key(dw[2][31:16], dw[3][15:0]);
      if (index != cq.expected_index)
        fail($sformatf("CQ %0d: CQE written at entry %0d, expected entry %0d", cqid, index,
                       cq.expected_index));
      cq.expected_index = (index + 1) % cq.entries;
      if (cq.expected_index == 0) cq.phase = !cq.phase;
      lost_completions++;
      if (outstanding.exists(key)) begin
        outstanding[key].done = 1;
        outstanding.delete(key);
      end else fail($sformatf("CQ %0d: lost CQE for SQ %0d CID %0d matches no outstanding command",
                              cqid, dw[2][31:16], dw[3][15:0]));
      note($sformatf("CQE at CQ %0d entry %0d got an error response", cqid, index));
    endfunction

    // Check one CQE written to host memory
    function int completion_arrived(int cqid, int unsigned index, bit [31:0] dw[4]);
      fxn_tb_cq cq = cqs[cqid];
      bit [14:0] status = dw[3][31:17];
      int sqid = dw[2][31:16];
      bit [15:0] cid = dw[3][15:0];
      bit [15:0] head = dw[2][15:0];
      string key = command_key(sqid, cid);
      fxn_tb_cmd cmd;
      cqe_t record;

      record.cq = cqid;
      record.index = index;
      record.dw = dw;
      record.cycle = cycle;
      cqe_log.push_back(record);

      // Entry order and phase
      if (index != cq.expected_index)
        fail($sformatf("CQ %0d: CQE written at entry %0d, expected entry %0d", cqid, index,
                       cq.expected_index));
      if (dw[3][16] != cq.phase)
        fail($sformatf("CQ %0d entry %0d: phase %0d, expected %0d", cqid, index, dw[3][16],
                       cq.phase));
      if ((index + 1) % cq.entries == cq.head_rung)
        fail($sformatf("CQ %0d: entry %0d written while the CQ was full (head %0d)", cqid, index,
                       cq.head_rung));
      cq.expected_index = (index + 1) % cq.entries;
      if (cq.expected_index == 0) cq.phase = !cq.phase;
      cover_cqe(cqid, index);

      if (discard_completions) begin
        fail($sformatf("CQ %0d: CQE for SQ %0d CID %0d written after controller disable", cqid, sqid,
                       cid));
        return -1;
      end
      if (!outstanding.exists(key)) begin
        fail($sformatf("CQ %0d: CQE for SQ %0d CID %0d matches no outstanding command", cqid, sqid,
                       cid));
        return -1;
      end
      cmd = outstanding[key];
      outstanding.delete(key);
      status_count[status]++;
      cmd.status = status;
      cmd.done = 1;
      cmd.done_cycle = cycle;
      completions++;

      // Fields
      if (sqid >= QueueCount || sqs[sqid].cq != cqid)
        fail($sformatf("%s: CQE on CQ %0d, expected CQ %0d", cmd.describe(), cqid, sqs[sqid].cq));
      if (!cmd.allows(status) && racing_status_allowed(cmd, status))
        note($sformatf("%s: status %s, allowed because an overlapping Write ran beside it", cmd.describe(),
                       status_name(status)));
      else if (!cmd.allows(status))
        fail($sformatf("%s: status %s (%04h), expected %s", cmd.describe(), status_name(status),
                       status, cmd.allowed_text()));
      if (dw[0] != cmd.dw0)
        fail($sformatf("%s: DW0 %08h, expected %08h", cmd.describe(), dw[0], cmd.dw0));
      if (dw[1] != 0) fail($sformatf("%s: DW1 %08h, expected 0", cmd.describe(), dw[1]));

      // SQ head moves forward only, up to the tail
      begin
        fxn_tb_sq sq = sqs[sqid];
        int unsigned moved = (head + sq.entries - sq.head) % sq.entries;
        if (head >= sq.entries || moved > sq.submitted - sq.head_count)
          fail($sformatf("%s: SQ head %0d is not between the last head %0d and the tail %0d",
                         cmd.describe(), head, sq.head, sq.tail));
        else begin
          // The host may reuse an entry once the head has passed it, so its fetch must be done
          for (int unsigned k = 0; k < moved; k++) begin
            int unsigned entry = (sq.head + k) % sq.entries;
            if (fetch_pending.exists(fetch_key(sqid, entry)) && fetch_pending[fetch_key(sqid, entry)] > 0)
              fail($sformatf("%s: SQ head %0d passes entry %0d, whose fetch has not returned",
                             cmd.describe(), head, entry));
          end
          sq.head = head;
          sq.head_count += moved;
          if (sq.head_count <= cmd.sq_position)
            fail($sformatf("%s: SQ head %0d does not cover the command at entry %0d",
                           cmd.describe(), head, cmd.sq_index));
        end
      end

      check_effects(cmd, status);
      cover_command(cmd, status, dw);
      if (release_buffers) release_host_buffers(cmd);
      remove_owner(allowed_writes, cmd.id);
      remove_owner(allowed_reads, cmd.id);
      finished.push_back(cmd);
      if (verbosity > 1)
        note($sformatf("completed %s with %s", cmd.describe(), status_name(status)));
      return cmd.id;
    endfunction
  endclass

  // Set from the second clock edge on
  bit reset_checks;

  // Shared state, built before any process starts
  fxn_tb_env env = new();

`include "fxn_tb_cvs_model.svh"

endpackage
