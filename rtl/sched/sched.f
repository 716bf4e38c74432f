rtl/sched/stn_sched_pkg.sv
rtl/sched/stn_sched_dispatch.sv
rtl/sched/stn_sched_load.sv
rtl/sched/stn_sched_decode.sv
rtl/sched/stn_sched_output.sv
rtl/sched/stn_sched_encode.sv
rtl/sched/stn_sched_stats.sv
rtl/sched/stn_sched.sv
