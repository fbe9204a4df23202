[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 25
timeout 300

# Prove: unbounded by abc pdr, with no lemmas. Cover: the last beat of a
# watched block, with and without the uncorrectable flag, which also shows
# that the input rules leave blocks to deliver.
[engines]
prove: abc pdr
cover: smtbmc yices

# CODE_R 3. Last windows arrive as the schedule spaces them, 56 edges or
# more apart, with free decisions, and one information bit and the row checks
# of one block are watched.
[script]
read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 kpf_pcd_pkg.sv kpf_pcd_out.sv kpf_fv_pcd_out.sv --top kpf_fv_pcd_out
prep -top kpf_fv_pcd_out
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pcd_pkg.sv
../rtl/kpf_pcd_out.sv
kpf_fv_pcd_out.sv
