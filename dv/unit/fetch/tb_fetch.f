-f rtl/lib/macro/macro_models.f
rtl/pkg/fxn_pkg.sv
rtl/lib/fxn_lib_fifo.sv
rtl/lib/fxn_lib_ram_1r1w.sv
rtl/lib/fxn_lib_skid.sv
rtl/fetch/fxn_fetch_arb.sv
rtl/fetch/fxn_fetch_slot_pool.sv
rtl/fetch/fxn_fetch_quota.sv
rtl/fetch/fxn_fetch_deliver.sv
rtl/fetch/fxn_fetch.sv
rtl/hif/fxn_hif_bfifo.sv
rtl/hif/fxn_hif_rd.sv
rtl/hif/fxn_hif_wr.sv
rtl/hif/fxn_hif.sv
dv/tb/fxn_tb_watchdog.sv
dv/unit/fetch/tb_fetch.sv
