[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -f epoch.f dtx_epoch_formal.sv --top dtx_epoch_formal
prep -top dtx_epoch_formal
flatten
opt -fast
splitcells
opt_clean
opt_dff
splitcells
opt -fast
opt_mem
opt_clean

[files]
epoch.f
dtx_epoch_formal.sv
