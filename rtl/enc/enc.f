rtl/enc/stn_enc_pkg.sv
rtl/enc/stn_enc_input.sv
rtl/enc/stn_enc_trellis.sv
rtl/enc/stn_enc_walk.sv
rtl/enc/stn_enc_pack.sv
rtl/enc/stn_enc.sv
