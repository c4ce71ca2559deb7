[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_id_window rtl/evb_id_window.sv formal/evb_id_window_bind.sv
prep -top evb_id_window

[files]
rtl rtl
formal dv/formal
