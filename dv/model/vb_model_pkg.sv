// Transaction-level reference model of Vyborg-OFDM
package vb_model_pkg;
  import vb_pkg::*;

  `include "vb_model_numeric.svh"
  `include "vb_model_carrier_map.svh"
  `include "vb_model_tables.svh"
  `include "vb_model_output.svh"
  `include "vb_model_tps.svh"
  `include "vb_model_regs.svh"
  `include "vb_model_pilot.svh"
  `include "vb_model_phase.svh"
  `include "vb_model_eq.svh"
  `include "vb_model_fft.svh"
  `include "vb_model_tint.svh"
  `include "vb_model_fint.svh"
  `include "vb_model_tapest.svh"
  `include "vb_model_pilot_ls.svh"
  `include "vb_model_dd.svh"
  `include "vb_model_ingress.svh"
  `include "vb_model_top.svh"

endpackage
