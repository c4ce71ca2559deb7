[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --best-effort-hierarchy -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -I rtl -I formal -y rtl -y formal --libext .sv --top evb_admit_room rtl/evb_admit_room.sv formal/evb_admit_room_bind.sv
hierarchy -top evb_admit_room
cutpoint evb_admit_room/w:headroom_room_q evb_admit_room/w:space_busy_d
hierarchy -top evb_admit_room
prep -top evb_admit_room

[files]
rtl rtl
formal dv/formal
