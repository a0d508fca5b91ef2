package alk_model_pkg;
  // drop reason the model gives to input buffer admission, above the verdict reasons
  localparam int ALK_REASON_IBUF = 16;

  `include "alk_frame.svh"
  `include "alk_fwd_model.svh"
  `include "alk_ptp_model.svh"
  `include "alk_sched_model.svh"
  `include "alk_psfp_model.svh"
endpackage
