[tasks]
prove
prove_r5
cover

[options]
prove: mode prove
prove: depth 2
prove_r5: mode prove
prove_r5: depth 2
cover: mode cover
cover: depth 8
timeout 300

# Prove and prove_r5: k-induction at depth 2 with the lemma that the array
# holds the watched values. Cover: a value written by rows and read by
# columns, and the converse.
[engines]
prove: smtbmc bitwuzla
prove_r5: smtbmc bitwuzla
cover: smtbmc yices

# CODE_R 3, and CODE_R 5 for more than one line per window cycle. Every
# input is free, and the watched row and column are free and constant.
[script]
prove: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 kpf_pcd_pkg.sv kpf_pcd_array.sv kpf_fv_pcd_array.sv --top kpf_fv_pcd_array
prove_r5: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=5 kpf_pcd_pkg.sv kpf_pcd_array.sv kpf_fv_pcd_array.sv --top kpf_fv_pcd_array
cover: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 kpf_pcd_pkg.sv kpf_pcd_array.sv kpf_fv_pcd_array.sv --top kpf_fv_pcd_array
prep -top kpf_fv_pcd_array
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pcd_pkg.sv
../rtl/kpf_pcd_array.sv
kpf_fv_pcd_array.sv
