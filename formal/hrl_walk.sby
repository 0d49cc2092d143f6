# Bounded proof: BMC to depth 36 from reset, both contexts holding frames of
# at most three arbitrary hits, which covers both walks to their release.
# The cell banks, hit table and pend register are spec-level models in the
# harness; with the RTL store and pend units the solver stalls near depth 32.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 36
cover: mode cover
cover: depth 36

[engines]
smtbmc yices

[script]
read_slang -DHRL_SMALL --top hrl_walk_formal -G FRAME_HITS_MAX=3 hrl_pkg.sv hrl_walk.sv hrl_walk_formal.sv
prep -top hrl_walk_formal

[files]
../rtl/hrl_pkg.sv
../rtl/hrl_walk.sv
hrl_walk_formal.sv
