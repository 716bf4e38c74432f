[tasks]
k40 fixed
k48 fixed
k56 fixed
k64 fixed
k40_any any
k48_any any
k56_any any
k64_any any

[options]
mode bmc
k40: depth 131
k48: depth 133
k56: depth 135
k64: depth 137
k40_any: depth 131
k48_any: depth 133
k56_any: depth 135
k64_any: depth 137

[engines]
fixed: abc bmc3
any: smtbmc bitwuzla

[script]
k40: read_slang -DSYNTHESIS -G K=40 -G F1=3 -G F2=10 -G ANY_PAIR=0 -G DEPTH=131 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k48: read_slang -DSYNTHESIS -G K=48 -G F1=7 -G F2=12 -G ANY_PAIR=0 -G DEPTH=133 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k56: read_slang -DSYNTHESIS -G K=56 -G F1=19 -G F2=42 -G ANY_PAIR=0 -G DEPTH=135 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k64: read_slang -DSYNTHESIS -G K=64 -G F1=7 -G F2=16 -G ANY_PAIR=0 -G DEPTH=137 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k40_any: read_slang -DSYNTHESIS -G K=40 -G ANY_PAIR=1 -G DEPTH=131 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k48_any: read_slang -DSYNTHESIS -G K=48 -G ANY_PAIR=1 -G DEPTH=133 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k56_any: read_slang -DSYNTHESIS -G K=56 -G ANY_PAIR=1 -G DEPTH=135 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
k64_any: read_slang -DSYNTHESIS -G K=64 -G ANY_PAIR=1 -G DEPTH=137 stn_pkg.sv stn_qpp_pkg.sv stn_qpp_prime_pkg.sv stn_qpp_setup.sv stn_qpp.sv stn_qpp_check.sv stn_qpp_formal.sv --top stn_qpp_formal
prep -top stn_qpp_formal

[files]
rtl/pkg/stn_pkg.sv
rtl/qpp/stn_qpp_pkg.sv
rtl/qpp/stn_qpp_prime_pkg.sv
rtl/qpp/stn_qpp_setup.sv
rtl/qpp/stn_qpp.sv
rtl/qpp/stn_qpp_check.sv
dv/formal/qpp/stn_qpp_formal.sv
