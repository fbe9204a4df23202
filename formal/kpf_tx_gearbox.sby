[tasks]
stream
pipeline
watch
cover
cover_watch

[options]
stream: mode prove
stream: depth 2
pipeline: mode prove
pipeline: depth 2
watch: mode prove
watch: depth 2
cover: mode cover
cover: depth 50
cover_watch: mode cover
cover_watch: depth 10
timeout 300

# Stream: k-induction at depth 2 with the frame lemma. Pipeline: k-induction
# at depth 2 with the fill and stage lemmas. Watch: k-induction at depth 2
# with the watched bit lemmas, taking the pipeline lemmas as assumptions
# because the pipeline task proves them. Cover: a watched bit held past a
# whole chunk and landing in the last chunk bit, the word ahead of a marker,
# the OH block of the second frame in a short word. Cover_watch: a landing
# under the assumptions of the watch task.
[engines]
stream: smtbmc bitwuzla
pipeline: smtbmc bitwuzla
watch: smtbmc bitwuzla
cover: smtbmc yices
cover_watch: smtbmc yices

# M of 1 or 2, the legal word stream of the timer, every block bit free and
# one watched bit of one block followed to the lane chunk
[script]
pipeline: read_slang -DFORMAL -DSYNTHESIS -G M_MAX=2 -G PART=1 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_gearbox.sv kpf_fv_tx_gearbox.sv --top kpf_fv_tx_gearbox
stream: read_slang -DFORMAL -DSYNTHESIS -G M_MAX=2 -G PART=0 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_gearbox.sv kpf_fv_tx_gearbox.sv --top kpf_fv_tx_gearbox
watch: read_slang -DFORMAL -DSYNTHESIS -G M_MAX=2 -G PART=2 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_gearbox.sv kpf_fv_tx_gearbox.sv --top kpf_fv_tx_gearbox
cover: read_slang -DFORMAL -DSYNTHESIS -G M_MAX=2 -G PART=0 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_gearbox.sv kpf_fv_tx_gearbox.sv --top kpf_fv_tx_gearbox
cover_watch: read_slang -DFORMAL -DSYNTHESIS -G M_MAX=2 -G PART=2 kpf_pkg.sv kpf_tx_pkg.sv kpf_tx_gearbox.sv kpf_fv_tx_gearbox.sv --top kpf_fv_tx_gearbox
prep -top kpf_fv_tx_gearbox
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_tx_pkg.sv
../rtl/kpf_tx_gearbox.sv
kpf_fv_tx_gearbox.sv
