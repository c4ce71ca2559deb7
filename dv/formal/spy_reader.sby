[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_spy rtl/evb_spy.sv formal/evb_spy_bind.sv
prep -top evb_spy

[files]
rtl rtl
formal dv/formal
