[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 190
timeout 300

# Prove: k-induction at depth 2 with the lemmas of the harness, among them
# the spread of the arrays' loads that bounds the wait and the blocks still
# ahead of the followed one. Cover: a watched block taken, a block that
# completes at a load edge and waits a window, a restarted block, a take
# while disabled, and the last window of a followed block that had another
# ahead of it, at step 179.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# CODE_R 3. The input and the tables are free, complete blocks end 64 edges
# or more apart, and one row of one block is watched.
[script]
read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 kpf_pcd_pkg.sv kpf_pcd_in.sv kpf_pcd_sched.sv kpf_fv_pcd_sched.sv --top kpf_fv_pcd_sched
prep -top kpf_fv_pcd_sched
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pcd_pkg.sv
../rtl/kpf_pcd_in.sv
../rtl/kpf_pcd_sched.sv
kpf_fv_pcd_sched.sv
