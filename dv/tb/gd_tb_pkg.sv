// Testbench classes of the switch: packets, link and NIC models, reference model, firmware

package gd_tb_pkg;
  // Header fields widen into int counters all through the classes, and the 3-bit VL field
  // indexes arrays of NUM_VLS entries, which are shorter in reduced builds
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  import gd_pkg::*;

  `include "gd_tb_regs.svh"
  `include "gd_tb_packet.svh"
  `include "gd_tb_model.svh"
  `include "gd_tb_scoreboard.svh"
  `include "gd_tb_link.svh"
  `include "gd_tb_firmware.svh"
  `include "gd_tb_env.svh"
endpackage
