[tasks]
layer0
layer1
layer2
tag
cover

[options]
layer0: mode prove
layer0: depth 2
layer1: mode prove
layer1: depth 2
layer2: mode prove
layer2: depth 2
tag: mode prove
cover: mode cover
cover: depth 20
timeout 300

# Layer0: k-induction at depth 2 on the stage lemmas, the syndrome step of
# every candidate flip and the least rank. Layer1: k-induction at depth 2 on
# the check of each candidate against its flips, the slot flips and the
# decision, assuming layer0. Layer2: k-induction at depth 2 on the codeword
# of every valid candidate and of every decision, assuming layer0 and
# layer1. Tag: unbounded by abc pdr, the tag delayed by SISO_STAGES edges.
# Cover: a valid candidate of even parity, and a decision that corrects two
# bits.
[engines]
layer0: smtbmc bitwuzla
layer1: smtbmc bitwuzla
layer2: smtbmc bitwuzla
tag: abc pdr
cover: smtbmc yices

# CODE_R 3. Lines, extrinsic values and tags, alpha and beta among them, are
# free at every edge.
[script]
layer0: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 -G PART=0 kpf_pcd_pkg.sv kpf_pcd_siso_lrp.sv kpf_pcd_siso_chase.sv kpf_pcd_siso_decide.sv kpf_pcd_siso_soft.sv kpf_pcd_siso.sv kpf_fv_pcd_siso.sv --top kpf_fv_pcd_siso
layer1: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 -G PART=1 kpf_pcd_pkg.sv kpf_pcd_siso_lrp.sv kpf_pcd_siso_chase.sv kpf_pcd_siso_decide.sv kpf_pcd_siso_soft.sv kpf_pcd_siso.sv kpf_fv_pcd_siso.sv --top kpf_fv_pcd_siso
layer2: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 -G PART=2 kpf_pcd_pkg.sv kpf_pcd_siso_lrp.sv kpf_pcd_siso_chase.sv kpf_pcd_siso_decide.sv kpf_pcd_siso_soft.sv kpf_pcd_siso.sv kpf_fv_pcd_siso.sv --top kpf_fv_pcd_siso
tag: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 -G PART=4 kpf_pcd_pkg.sv kpf_pcd_siso_lrp.sv kpf_pcd_siso_chase.sv kpf_pcd_siso_decide.sv kpf_pcd_siso_soft.sv kpf_pcd_siso.sv kpf_fv_pcd_siso.sv --top kpf_fv_pcd_siso
cover: read_slang -DFORMAL -DSYNTHESIS -G CODE_R=3 -G PART=3 kpf_pcd_pkg.sv kpf_pcd_siso_lrp.sv kpf_pcd_siso_chase.sv kpf_pcd_siso_decide.sv kpf_pcd_siso_soft.sv kpf_pcd_siso.sv kpf_fv_pcd_siso.sv --top kpf_fv_pcd_siso
prep -top kpf_fv_pcd_siso
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pcd_pkg.sv
../rtl/kpf_pcd_siso_lrp.sv
../rtl/kpf_pcd_siso_chase.sv
../rtl/kpf_pcd_siso_decide.sv
../rtl/kpf_pcd_siso_soft.sv
../rtl/kpf_pcd_siso.sv
kpf_fv_pcd_siso.sv
