[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_sched_hold rtl/evb_sched_hold.sv formal/evb_sched_hold_bind.sv
prep -top evb_sched_hold

[files]
rtl rtl
formal dv/formal
