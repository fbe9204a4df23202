[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 300

# Prove: k-induction at depth 2 with the ledger, fill and teardown lemmas of
# the harness. Cover: a full line, a block raised above its pad, the longest
# pad kept exactly, a teardown right behind a block.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# The package sizes with 24 symbols a chunk and the full 496-bit data path.
# Every input is free within the input rules of the harness.
[script]
read_slang -DFORMAL -DSYNTHESIS kpf_pkg.sv kpf_deinterleave_gearbox.sv kpf_fv_deinterleave_gearbox.sv --top kpf_fv_deinterleave_gearbox
prep -top kpf_fv_deinterleave_gearbox
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_deinterleave_gearbox.sv
kpf_fv_deinterleave_gearbox.sv
