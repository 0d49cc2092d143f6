# prove: unbounded proof by 1-induction, each step from any state that meets every assertion
# cover: reachability from reset, with the environment acting as early as the rules allow
[tasks]
prove
cover

[options]
vcd_sim on
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 90

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DHRL_SMALL -DSYNTHESIS --top hrl_walk_formal hrl_pkg.sv hrl_clkgate.sv hrl_ram_sp.sv hrl_pend_enc.sv hrl_pend.sv hrl_idstore_scrub.sv hrl_idstore.sv hrl_walk.sv hrl_formal_icg.sv hrl_walk_formal.sv
cover: read_slang -DHRL_SMALL -DSYNTHESIS --top hrl_walk_formal -G COVER_GUIDE=1 hrl_pkg.sv hrl_clkgate.sv hrl_ram_sp.sv hrl_pend_enc.sv hrl_pend.sv hrl_idstore_scrub.sv hrl_idstore.sv hrl_walk.sv hrl_formal_icg.sv hrl_walk_formal.sv
prep -top hrl_walk_formal
cover: chformal -remove -assert
memory_map
opt -fast

[files]
../rtl/hrl_pkg.sv
../rtl/hrl_clkgate.sv
../rtl/hrl_ram_sp.sv
../rtl/hrl_pend_enc.sv
../rtl/hrl_pend.sv
../rtl/hrl_idstore_scrub.sv
../rtl/hrl_idstore.sv
../rtl/hrl_walk.sv
hrl_formal_icg.sv
hrl_walk_formal.sv
