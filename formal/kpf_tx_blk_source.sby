[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
timeout 300

# Prove: k-induction at depth 2 with the ready lemmas of the harness. Cover:
# a write, a write into the last free entry, a disable right after a write.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# Slot 0 with the full block width, every input free within the enable rule
[script]
read_slang -DFORMAL -DSYNTHESIS kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_fifo.sv kpf_tx_oh_build.sv kpf_tx_blk_source.sv kpf_fv_tx_blk_source.sv --top kpf_fv_tx_blk_source
prep -top kpf_fv_tx_blk_source
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_tx_pkg.sv
../rtl/kpf_tx_fifo.sv
../rtl/kpf_tx_oh_build.sv
../rtl/kpf_tx_blk_source.sv
kpf_fv_tx_blk_source.sv
