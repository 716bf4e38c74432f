[tasks]
base
own
cover

[options]
base: mode bmc
base: depth 32
own: mode prove
own: depth 8
cover: mode cover
cover: depth 60

[engines]
base: abc bmc3
own: smtbmc yices
cover: smtbmc yices

[script]
base: read_slang -DSYNTHESIS stn_pkg.sv stn_sched_pkg.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_decode.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_stop_reader_free.sv stn_stop_crc_free.sv stn_stop_packer_free.sv stn_stop.sv stn_ram_1p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_own_formal.sv --top stn_own_formal
own: read_slang -DSYNTHESIS stn_pkg.sv stn_sched_pkg.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_decode.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_stop_reader_free.sv stn_stop_crc_free.sv stn_stop_packer_free.sv stn_stop.sv stn_ram_1p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_own_formal.sv --top stn_own_formal
cover: read_slang -DSYNTHESIS -G CHECK_LLR=0 -G CHECK_HARD=0 -G COVER=1 stn_pkg.sv stn_sched_pkg.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_decode.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_stop_reader_free.sv stn_stop_crc_free.sv stn_stop_packer_free.sv stn_stop.sv stn_ram_1p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_own_formal.sv --top stn_own_formal
setundef -undriven -anyseq
prep -top stn_own_formal
cutpoint w:u_env.u_sched.u_dispatch.param_ok w:u_env.u_sched.u_dispatch.enc_param_ok w:u_env.u_sched.u_load.estimate_r w:u_env.u_sched.u_decode.left_r
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/pkg/stn_pkg.sv
rtl/sched/stn_sched_pkg.sv
rtl/sched/stn_sched_dispatch.sv
rtl/sched/stn_sched_load.sv
rtl/sched/stn_sched_decode.sv
rtl/sched/stn_sched_output.sv
rtl/sched/stn_sched_encode.sv
rtl/sched/stn_sched.sv
rtl/stop/stn_stop.sv
dv/formal/common/stn_ram_1p_free.sv
dv/formal/common/stn_qpp_check_free.sv
dv/formal/common/stn_sched_stats_free.sv
dv/formal/common/stn_sched_env.sv
dv/formal/own/stn_stop_reader_free.sv
dv/formal/own/stn_stop_crc_free.sv
dv/formal/own/stn_stop_packer_free.sv
dv/formal/own/stn_own_formal.sv
