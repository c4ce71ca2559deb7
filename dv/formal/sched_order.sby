[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --best-effort-hierarchy -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -DEVB_SCHED_PART=1 -DEVB_SCHED_ONE_QUEUE -G FlagDelay=1 -I rtl -I formal -y rtl -y formal --libext .sv --top evb_sched rtl/evb_sched.sv formal/evb_sched_bind.sv
hierarchy -top evb_sched
cutpoint evb_sched/t:evb_drr*
hierarchy -top evb_sched
prep -top evb_sched

[files]
rtl rtl
formal dv/formal
