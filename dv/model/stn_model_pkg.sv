package stn_model_pkg;
  import stn_pkg::*;

  // Null marker in encoder streams (filler positions of d0 and d1)
  localparam int NULL_BIT = -1;

  `include "stn_model_util.svh"
  `include "stn_rm_model.svh"
  `include "stn_esd_model.svh"
  `include "stn_siso_model.svh"
  `include "stn_siso_r4_model.svh"
  `include "stn_turbo_model.svh"
  `include "stn_job_model.svh"
  `include "stn_channel.svh"

endpackage
