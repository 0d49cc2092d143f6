# prove: k-induction of the frame checks with the harness invariants (tlast, frame order, output
# hold, frame_done). records: the same with the watched frame's record and hit count, outside CI
# for its run time. cover and cover_frame: a directed watched frame of two clusters, to its second
# side and to its frame record. The order of hits and clusters is proved in hrl_emit_order.sby.
[tasks]
prove
records
cover
cover_frame

[options]
prove: mode prove
prove: depth 3
records: mode prove
records: depth 3
cover: mode cover
cover: depth 17
cover_frame: mode cover
cover_frame: depth 40

[engines]
prove: smtbmc bitwuzla
records: smtbmc bitwuzla
cover: smtbmc yices
cover_frame: smtbmc yices

[script]
prove: read_slang -DHRL_SMALL -G CHECKS=0 --top hrl_emit_formal -f files.f
records: read_slang -DHRL_SMALL -G CHECKS=1 --top hrl_emit_formal -f files.f
cover: read_slang -DHRL_SMALL -G CHECKS=2 -G COVER_SCENARIO=1 --top hrl_emit_formal -f files.f
cover_frame: read_slang -DHRL_SMALL -G CHECKS=2 -G COVER_SCENARIO=2 --top hrl_emit_formal -f files.f
prep -top hrl_emit_formal

[file files.f]
hrl_pkg.sv
hrl_emit_pkg.sv
hrl_emit_formal_pkg.sv
hrl_emit_ram.sv
hrl_emit_fifo.sv
hrl_emit_div_free.sv
hrl_ram_fifo.sv
hrl_emit_stack.sv
hrl_emit_read.sv
hrl_emit_axis.sv
hrl_emit.sv
hrl_emit_walk_env.sv
hrl_emit_bench.sv
hrl_emit_formal.sv

[files]
../rtl/hrl_pkg.sv
../rtl/hrl_emit_pkg.sv
hrl_emit_formal_pkg.sv
hrl_emit_ram.sv
../rtl/hrl_emit_fifo.sv
hrl_emit_div_free.sv
../rtl/hrl_ram_fifo.sv
../rtl/hrl_emit_stack.sv
../rtl/hrl_emit_read.sv
../rtl/hrl_emit_axis.sv
../rtl/hrl_emit.sv
hrl_emit_walk_env.sv
hrl_emit_bench.sv
hrl_emit_formal.sv
