[tasks]
depth4
depth5
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 --top cla_fifo_fv cla_ram_1r1w.sv cla_fifo.sv cla_fifo_fv.sv
depth5: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=5 --top cla_fifo_fv cla_ram_1r1w.sv cla_fifo.sv cla_fifo_fv.sv
depth8: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=8 --top cla_fifo_fv cla_ram_1r1w.sv cla_fifo.sv cla_fifo_fv.sv
prep -top cla_fifo_fv

[files]
../rtl/common/cla_ram_1r1w.sv
../rtl/common/cla_fifo.sv
cla_fifo_fv.sv
