[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_sched_queues rtl/evb_sched_queues.sv formal/evb_sched_queues_bind.sv
prep -top evb_sched_queues

[files]
rtl rtl
formal dv/formal
