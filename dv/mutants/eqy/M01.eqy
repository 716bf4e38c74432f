[gold]
read_slang -DSYNTHESIS gold/syn/stubs/sg13g2_sram_stubs.v gold/rtl/pkg/stn_pkg.sv gold/rtl/prim/stn_prim_pkg.sv gold/rtl/prim/stn_ram_1p.sv gold/rtl/prim/stn_ram_2p.sv gold/rtl/prim/stn_sram_1p_tile.sv gold/rtl/prim/stn_sram_2p_tile.sv gold/rtl/csr/stn_csr_axil.sv gold/rtl/csr/stn_csr_desc.sv gold/rtl/csr/stn_csr.sv --top stn_csr
prep -top stn_csr

[gate]
read_slang -DSYNTHESIS gate/syn/stubs/sg13g2_sram_stubs.v gate/rtl/pkg/stn_pkg.sv gate/rtl/prim/stn_prim_pkg.sv gate/rtl/prim/stn_ram_1p.sv gate/rtl/prim/stn_ram_2p.sv gate/rtl/prim/stn_sram_1p_tile.sv gate/rtl/prim/stn_sram_2p_tile.sv gate/rtl/csr/stn_csr_axil.sv gate/rtl/csr/stn_csr_desc.sv gate/rtl/csr/stn_csr.sv --top stn_csr
prep -top stn_csr

# Ports, registers and RAMs are the cut points, so the merged write value is compared only
# where a register or the accept decision takes it
[match *]
nodefault

[match RM_*]
gold-match *

[match stn_csr]
gold-match i_*
gold-match o_*
gold-match *_r
gold-match *u_macro
gold-match *u_tile.o_rdata
gold-match *.memory

[strategy sat]
use sat
depth 5
