// Testbench classes of the switch: packets, link and NIC models, reference model, firmware

package gd_tb_pkg;
  // Header fields widen into int counters all through the classes
  /* verilator lint_off WIDTHEXPAND */
  import gd_pkg::*;

  `include "gd_tb_regs.svh"
  `include "gd_tb_packet.svh"
  `include "gd_tb_model.svh"
  `include "gd_tb_scoreboard.svh"
  `include "gd_tb_link.svh"
  `include "gd_tb_firmware.svh"
  `include "gd_tb_env.svh"
endpackage
