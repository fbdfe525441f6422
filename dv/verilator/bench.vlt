// Testbench settings for the Verilator builds
`verilator_config

// Keep the test tasks out of line
// The test tasks of these files carry no_inline_task. Copied into every call site, they made the
// top-level bench one coroutine of over 500,000 lines, which the C++ compiler took longer than
// 20 CPU minutes on. They are called only from processes that wait on time, and Verilator
// schedules the writes that such a process makes through a call, so IMPURE does not apply.
lint_off -rule IMPURE -file "*dv/tb/fxn_tb_*.svh"

// Keep the instance tasks of the four-instance bench out of line
// The bench's initial block and its forks call them, so the same reason holds.
lint_off -rule IMPURE -file "*dv/tb/fxn_tb_quad_port.sv"
lint_off -rule IMPURE -file "*dv/unit/track/tb_track_lock*"
lint_off -rule IMPURE -file "*dv/unit/pi/tb_pi.sv"

// Let the SGL walker model read the bench's host tables
// The model_walk function stays out of line because of its ref arguments. It only reads bad_line
// and host_desc, which the bench fills before it asks, so no write needs scheduling.
lint_off -rule IMPURE -file "*dv/unit/walk/tb_walk_sgl.sv"
