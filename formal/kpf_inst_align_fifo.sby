[tasks]
pdr
prove
cover

[options]
pdr: mode prove
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 300

# Pdr: unbounded by abc pdr on the module's own harness alone. Prove:
# k-induction, with the order lemmas of the wrapper, which plain induction
# needs because the RAM words are free at its start. Cover: full with a push
# and a pop, a pop refilled from the RAM, a flush when full.
[engines]
pdr: abc pdr
prove: smtbmc bitwuzla
cover: smtbmc yices

# Pdr and cover: DEPTH 4, WIDTH 8. Prove: DEPTH 16, WIDTH 8. The FIFO never
# looks at its data, and 8 bits number every entry apart.
[script]
pdr: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 -G WIDTH=8 kpf_ram_1r1w.sv kpf_inst_align_fifo.sv --top kpf_inst_align_fifo
pdr: prep -top kpf_inst_align_fifo
prove: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=16 -G WIDTH=8 kpf_ram_1r1w.sv kpf_inst_align_fifo.sv kpf_fv_inst_align_fifo.sv --top kpf_fv_inst_align_fifo
cover: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 -G WIDTH=8 kpf_ram_1r1w.sv kpf_inst_align_fifo.sv kpf_fv_inst_align_fifo.sv --top kpf_fv_inst_align_fifo
prove: prep -top kpf_fv_inst_align_fifo
cover: prep -top kpf_fv_inst_align_fifo
async2sync

[files]
../rtl/kpf_assert.svh
../rtl/kpf_ram_1r1w.sv
../rtl/kpf_inst_align_fifo.sv
kpf_fv_inst_align_fifo.sv
