[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang --best-effort-hierarchy -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -DEVB_ADMIT_PART=2 -I rtl -I formal -y rtl -y formal --libext .sv --top evb_admit rtl/evb_admit.sv formal/evb_admit_bind.sv
hierarchy -top evb_admit
cutpoint evb_admit/t:evb_admit_room* evb_admit/w:admit_ok_d evb_admit/w:reservable_q evb_admit/w:release_count_q evb_admit/w:return_q
hierarchy -top evb_admit
prep -top evb_admit

[files]
rtl rtl
formal dv/formal
