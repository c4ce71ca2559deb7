[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --best-effort-hierarchy -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -DEVB_ADMIT_PART=1 -I rtl -I formal -y rtl -y formal --libext .sv --top evb_admit rtl/evb_admit.sv formal/evb_admit_bind.sv
hierarchy -top evb_admit
cutpoint evb_admit/t:evb_admit_room*
hierarchy -top evb_admit
prep -top evb_admit

[files]
rtl rtl
formal dv/formal
