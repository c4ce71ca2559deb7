[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G Width=4 -G Depth=6 -I rtl -I formal -y rtl -y formal --libext .sv --top evb_fifo rtl/evb_fifo.sv formal/evb_fifo_bind.sv
prep -top evb_fifo

[files]
rtl rtl
formal dv/formal
