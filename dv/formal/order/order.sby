[tasks]
base
order
head
age
cover

[options]
base: mode bmc
base: depth 42
order: mode prove
order: depth 6
head: mode prove
head: depth 24
age: mode prove
age: depth 4
cover: mode cover
cover: depth 42

[engines]
base: abc bmc3
order: smtbmc yices
head: smtbmc yices
age: smtbmc yices
cover: smtbmc yices

[script]
base: read_slang -DSYNTHESIS -G SLOTS=4 stn_pkg.sv stn_sched_pkg.sv stn_csr_axil.sv stn_csr_desc.sv stn_csr.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_ram_1p_free.sv stn_ram_2p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_sched_decode_free.sv stn_order_formal.sv --top stn_order_formal
order: read_slang -DSYNTHESIS -G SLOTS=4 -G CHECK_HEAD=0 -G CHECK_AGE=0 stn_pkg.sv stn_sched_pkg.sv stn_csr_axil.sv stn_csr_desc.sv stn_csr.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_ram_1p_free.sv stn_ram_2p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_sched_decode_free.sv stn_order_formal.sv --top stn_order_formal
head: read_slang -DSYNTHESIS -G SLOTS=4 -G CHECK_AGE=0 stn_pkg.sv stn_sched_pkg.sv stn_csr_axil.sv stn_csr_desc.sv stn_csr.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_ram_1p_free.sv stn_ram_2p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_sched_decode_free.sv stn_order_formal.sv --top stn_order_formal
age: read_slang -DSYNTHESIS -G SLOTS=4 -G CHECK_HEAD=0 -G ASSUME_HEAD=1 stn_pkg.sv stn_sched_pkg.sv stn_csr_axil.sv stn_csr_desc.sv stn_csr.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_ram_1p_free.sv stn_ram_2p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_sched_decode_free.sv stn_order_formal.sv --top stn_order_formal
cover: read_slang -DSYNTHESIS -G SLOTS=4 -G CHECK_ORDER=0 -G CHECK_HEAD=0 -G CHECK_AGE=0 -G COVER=1 stn_pkg.sv stn_sched_pkg.sv stn_csr_axil.sv stn_csr_desc.sv stn_csr.sv stn_sched_dispatch.sv stn_sched_load.sv stn_sched_output.sv stn_sched_encode.sv stn_sched.sv stn_ram_1p_free.sv stn_ram_2p_free.sv stn_qpp_check_free.sv stn_sched_stats_free.sv stn_sched_env.sv stn_sched_decode_free.sv stn_order_formal.sv --top stn_order_formal
setundef -undriven -anyseq
prep -top stn_order_formal
cutpoint w:u_env.u_sched.u_dispatch.param_ok w:u_env.u_sched.u_dispatch.enc_param_ok w:u_env.u_sched.u_load.estimate_r w:u_csr.wr_old
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/pkg/stn_pkg.sv
rtl/sched/stn_sched_pkg.sv
rtl/csr/stn_csr_axil.sv
rtl/csr/stn_csr_desc.sv
rtl/csr/stn_csr.sv
rtl/sched/stn_sched_dispatch.sv
rtl/sched/stn_sched_load.sv
rtl/sched/stn_sched_output.sv
rtl/sched/stn_sched_encode.sv
rtl/sched/stn_sched.sv
dv/formal/common/stn_ram_1p_free.sv
dv/formal/order/stn_ram_2p_free.sv
dv/formal/common/stn_qpp_check_free.sv
dv/formal/common/stn_sched_stats_free.sv
dv/formal/common/stn_sched_env.sv
dv/formal/common/stn_stage_ahead.svh
dv/formal/order/stn_sched_decode_free.sv
dv/formal/order/stn_order_formal.sv
