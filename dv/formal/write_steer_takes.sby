[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_write_steer rtl/evb_write_steer.sv formal/evb_write_steer_bind.sv
prep -top evb_write_steer

[files]
rtl rtl
formal dv/formal
