// Media port types

package fxn_media_pkg;
  import fxn_pkg::*;

  localparam int unsigned MEDIA_SEQ_W = 16;

  typedef struct packed {
    logic is_read;
    ns_t ns;
    logic [NLB_W-1:0] nlb;
  } media_tag_info_t;

  typedef enum logic [2:0] {
    FAIL_UNCORR,
    FAIL_DEALLOC,
    FAIL_GUARD,
    FAIL_APP,
    FAIL_REF
  } media_fail_kind_e;

  typedef struct packed {
    logic [NLB_W-1:0] blk;
    media_fail_kind_e kind;
  } media_fail_t;

  typedef struct packed {
    tag_t tag;
    logic [NLB_W-1:0] blk;
    logic error;
    logic uncorr;
  } media_pi_user_t;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    tag_t tag;
    logic last;
    logic [NLB_W-1:0] blk;
    logic dealloc;
    logic uncorr;
  } media_rd_beat_t;

  typedef struct packed {
    tag_t tag;
    media_status_e status;
    logic [MEDIA_SEQ_W-1:0] seq;
  } media_rsp_t;

endpackage
