[options]
mode prove

[engines]
abc pdr

[script]
read_slang --best-effort-hierarchy -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_buffer rtl/evb_buffer.sv formal/evb_buffer_bind.sv
hierarchy -top evb_buffer
cutpoint evb_buffer/t:evb_ram_1rw* evb_buffer/t:evb_write_steer*
hierarchy -top evb_buffer
prep -top evb_buffer

[files]
rtl rtl
formal dv/formal
