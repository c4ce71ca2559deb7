[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_read_arb rtl/evb_read_arb.sv formal/evb_read_arb_bind.sv
prep -top evb_read_arb

[files]
rtl rtl
formal dv/formal
