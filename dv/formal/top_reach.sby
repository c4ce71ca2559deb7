[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DEVB_BUILD_FORMAL -DEVB_TOP_PART=0 -DEVB_TOP_ENV=2 -DEVB_TOP_SHALLOW_COVERS -I rtl -I formal -y rtl -y formal --libext .sv --top evb_top rtl/evb_top.sv formal/evb_top_bind.sv
prep -top evb_top
script formal/top_free_cfg.ys
script formal/top_abstract.ys

[files]
rtl rtl
formal dv/formal
