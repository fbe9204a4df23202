[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 300

# Prove: k-induction at depth 2, with the lemmas of the harness. Cover: the
# map can commit a swap inside one slice and a lane taken across slices.
[engines]
smtbmc bitwuzla

# 8 lanes in 2 slices, all 8 groups, every input free
[script]
read_slang -DFORMAL -DSYNTHESIS -G LANES=8 kpf_pkg.sv kpf_lane_xbar.sv kpf_fv_lane_xbar.sv --top kpf_fv_lane_xbar
prep -top kpf_fv_lane_xbar
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_lane_xbar.sv
kpf_fv_lane_xbar.sv
