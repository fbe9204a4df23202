[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
timeout 840

# Prove: k-induction at depth 2 with the FIFO order and phase lemmas of the
# harness. Cover: a later marker read in lockstep on a PHY of two lanes.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# 8 lanes in 2 slices, FIFO_DEPTH 4, LAG_MAX 4, periods of 12 to 63 symbols.
# Lane words follow marker lock, the lanes that the map puts in one PHY share
# a period, and the configuration, map commit and map change are free.
[script]
read_slang -DFORMAL -DSYNTHESIS -G LANES=8 -G FIFO_DEPTH=4 -G LAG_MAX=4 kpf_pkg.sv kpf_ram_1r1w.sv kpf_lane_deskew_fifo.sv kpf_lane_deskew.sv kpf_fv_lane_deskew_align.sv --top kpf_fv_lane_deskew_align
prep -top kpf_fv_lane_deskew_align
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_pkg.sv
../rtl/kpf_ram_1r1w.sv
../rtl/kpf_lane_deskew_fifo.sv
../rtl/kpf_lane_deskew.sv
kpf_fv_lane_deskew_align.sv
