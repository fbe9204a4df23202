[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 3
full: mode prove
full: depth 3
cover: mode cover
cover: depth 20
timeout 300

# Prove and full: k-induction with the lemmas of the harness. Cover: a first
# read, and two PHYs reading in one cycle.
[engines]
prove: smtbmc bitwuzla
full: smtbmc bitwuzla
cover: smtbmc yices

# Prove and cover: 8 lanes in 2 slices, FIFO_DEPTH 4, LAG_MAX 4. Full: the
# package sizes, 32 lanes, FIFO_DEPTH 128, LAG_MAX 128. The lane map and
# every other input are free.
[script]
prove: read_slang -DFORMAL -DSYNTHESIS -G LANES=8 -G FIFO_DEPTH=4 -G LAG_MAX=4 kpf_pkg.sv kpf_ram_1r1w.sv kpf_lane_deskew_fifo.sv kpf_lane_deskew.sv kpf_fv_lane_deskew.sv --top kpf_fv_lane_deskew
cover: read_slang -DFORMAL -DSYNTHESIS -G LANES=8 -G FIFO_DEPTH=4 -G LAG_MAX=4 kpf_pkg.sv kpf_ram_1r1w.sv kpf_lane_deskew_fifo.sv kpf_lane_deskew.sv kpf_fv_lane_deskew.sv --top kpf_fv_lane_deskew
full: read_slang -DFORMAL -DSYNTHESIS kpf_pkg.sv kpf_ram_1r1w.sv kpf_lane_deskew_fifo.sv kpf_lane_deskew.sv kpf_fv_lane_deskew.sv --top kpf_fv_lane_deskew
prep -top kpf_fv_lane_deskew
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_ram_1r1w.sv
../rtl/kpf_lane_deskew_fifo.sv
../rtl/kpf_lane_deskew.sv
kpf_fv_lane_deskew.sv
