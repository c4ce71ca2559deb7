[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_sched_monitor rtl/evb_sched_monitor.sv formal/evb_sched_monitor_bind.sv
prep -top evb_sched_monitor

[files]
rtl rtl
formal dv/formal
