rtl/csr/stn_csr_axil.sv
rtl/csr/stn_csr_desc.sv
rtl/csr/stn_csr.sv
