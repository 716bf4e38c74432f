rtl/ratedm/stn_ratedm_pkg.sv
rtl/ratedm/stn_ratedm_ring.sv
rtl/ratedm/stn_ratedm_sbread.sv
rtl/ratedm/stn_ratedm_sbpack.sv
rtl/ratedm/stn_ratedm_walk.sv
rtl/ratedm/stn_ratedm_colbuf.sv
rtl/ratedm/stn_ratedm_tail.sv
rtl/ratedm/stn_ratedm.sv
