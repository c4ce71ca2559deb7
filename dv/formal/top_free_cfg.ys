# Free constant configuration

# Cut the active configuration register to a value that holds from reset on;
# the checker constrains it to what a load can give
flatten
cutpoint evb_top/u_csr.u_cfg.cfg_q
chtype -set $anyconst t:$anyseq
