+define+EVB_BUILD_REDUCED
-f rtl/evb_sim.f
+incdir+dv/units/sched
dv/units/sched/tb_evb_sched.sv
-f dv/formal/checks.f
dv/formal/evb_rr_arb_bind.sv
dv/formal/evb_sched_bind.sv
dv/formal/evb_sched_queues_check.sv
dv/formal/evb_sched_queues_bind.sv
