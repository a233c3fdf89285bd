package ct_model_pkg;
  import ct_pkg::*;

  // class members are written and read through handles, which lint does not follow
  /* verilator lint_off UNDRIVEN */
  // same reason
  /* verilator lint_off UNUSEDSIGNAL */
  // small helper classes share the header of the class they serve
  /* verilator lint_off DECLFILENAME */
  `include "ct_frame.svh"
  `include "ct_pcap.svh"
  `include "ct_model_sched.svh"
  `include "ct_model_cfg.svh"
  `include "ct_model_meter.svh"
  `include "ct_model_rcvy.svh"
  `include "ct_model_gate.svh"
  `include "ct_model_tsn.svh"
  `include "ct_model.svh"
  `include "ct_scoreboard.svh"
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

endpackage
