[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
timeout 300

# Prove: k-induction at depth 2 with the state lemmas of the harness. Cover:
# the four slices of a 400G PHY run and carry a word.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# Four slices from slice 0 with the same group view, every lane ready free
[script]
read_slang -DFORMAL -DSYNTHESIS -G SLICES=4 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_timer.sv kpf_fv_tx_timer_phy.sv --top kpf_fv_tx_timer_phy
prep -top kpf_fv_tx_timer_phy
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_tx_pkg.sv
../rtl/kpf_tx_timer.sv
kpf_fv_tx_timer_phy.sv
