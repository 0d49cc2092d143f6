# prove: the order checks with the watched entries. cover: the ring wrap and full ring covers from
# states that meet every check. response_prove: the bounded response of the watched frame, which
# assumes the checks and invariants that prove proves and proves the rank invariants of the
# response block on top of them.
[tasks]
prove
cover
response_prove

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
response_prove: mode prove
response_prove: depth 7

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
response_prove: smtbmc bitwuzla

[script]
prove: read_slang -DHRL_SMALL --top hrl_emit_order_formal -f files.f
cover: read_slang -DHRL_SMALL -G COVERS=1 --top hrl_emit_order_formal -f files.f
response_prove: read_slang -DHRL_SMALL -G RESPONSE=1 --top hrl_emit_order_formal -f files.f
prep -top hrl_emit_order_formal
cover: chformal -assert2assume
response_prove: chformal -assert2assume t:$assert t:$check %u c:g_response.* %d

[file files.f]
hrl_pkg.sv
hrl_emit_pkg.sv
hrl_emit_formal_pkg.sv
hrl_emit_ram_free.sv
hrl_emit_fifo.sv
hrl_emit_div_free.sv
hrl_ram_fifo.sv
hrl_emit_stack.sv
hrl_emit_read.sv
hrl_emit_axis.sv
hrl_emit.sv
hrl_emit_walk_env.sv
hrl_emit_bench.sv
hrl_emit_order_formal.sv

[files]
../rtl/hrl_pkg.sv
../rtl/hrl_emit_pkg.sv
hrl_emit_formal_pkg.sv
hrl_emit_ram_free.sv
../rtl/hrl_emit_fifo.sv
hrl_emit_div_free.sv
../rtl/hrl_ram_fifo.sv
../rtl/hrl_emit_stack.sv
../rtl/hrl_emit_read.sv
../rtl/hrl_emit_axis.sv
../rtl/hrl_emit.sv
hrl_emit_walk_env.sv
hrl_emit_bench.sv
hrl_emit_order_formal.sv
