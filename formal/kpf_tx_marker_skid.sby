[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 45
timeout 300

# Prove: k-induction at depth 2 with the timer and stage lemmas of the
# harness. Cover: a full skid, a pop of an empty skid just before the first
# word, a push while lane 0 holds its word.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# Slice 0 and its lane 0, with the descriptor stages of the gearbox and the
# lane deal in the harness, every lane ready free
[script]
read_slang -DFORMAL -DSYNTHESIS kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_timer.sv kpf_tx_marker.sv kpf_fv_tx_marker_skid.sv --top kpf_fv_tx_marker_skid
prep -top kpf_fv_tx_marker_skid
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_tx_pkg.sv
../rtl/kpf_tx_timer.sv
../rtl/kpf_tx_marker.sv
kpf_fv_tx_marker_skid.sv
