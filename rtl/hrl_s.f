+define+HRL_BUILD_S
rtl/hrl_pkg.sv
rtl/hrl_emit_pkg.sv
rtl/hrl_ram_sp.sv
rtl/hrl_clkgate.sv
rtl/hrl_reset_sync.sv
rtl/hrl_ram_fifo.sv
rtl/hrl_ingest_parse.sv
rtl/hrl_ingest_commit.sv
rtl/hrl_ingest.sv
rtl/hrl_idstore_scrub.sv
rtl/hrl_idstore.sv
rtl/hrl_pend_enc.sv
rtl/hrl_pend.sv
rtl/hrl_walk.sv
rtl/hrl_loop.sv
rtl/hrl_emit_fifo.sv
rtl/hrl_emit_div.sv
rtl/hrl_emit_stack.sv
rtl/hrl_emit_read.sv
rtl/hrl_emit_axis.sv
rtl/hrl_emit.sv
rtl/hrl_ctl_regs.sv
rtl/hrl_ctl.sv
rtl/hrl_top.sv
