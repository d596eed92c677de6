[options]
mode bmc
depth 13
multiclock off

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -f reorder.f dtx_reorder_formal.sv --top dtx_reorder_formal
prep -top dtx_reorder_formal
flatten
# Split wide muxes and registers so the unused PHV bits fall away
opt -fast
splitcells
opt_clean
opt_dff
splitcells
opt -fast
opt_dff
splitcells
opt -fast
opt_mem
opt_clean

[files]
reorder.f
dtx_reorder_formal.sv
