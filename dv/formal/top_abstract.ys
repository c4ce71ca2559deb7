# Block proof abstraction

# Flatten so that the cuts below can name any unit
flatten

# Take the cell payload out: the buffer banks return free data, and nothing
# reads the output data, register read data or status pins any more
cutpoint evb_top/u_buffer.gen_bank[*].u_ram.gen_flops.memory_q
delete -port evb_top/evt_tdata_o evb_top/evt_tkeep_o evb_top/prdata_o evb_top/pready_o evb_top/pslverr_o evb_top/irq_o evb_top/busy_o evb_top/busy_cause_o

# Drop the logic that only fed them
opt_clean -purge
opt -fast
splitcells
opt_clean -purge
