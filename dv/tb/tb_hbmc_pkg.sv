// Testbench classes of the top-level testbench
package tb_hbmc_pkg;

  import chw_pkg::*;
  import rs_check_pkg::*;

  `include "axi_burst.svh"
  `include "hbmc_addr_map.svh"
  `include "hbmc_ref_model.svh"
  `include "axi_master.svh"
  `include "apb_master.svh"
  `include "cmd_decoder.svh"
  `include "row_bus_monitor.svh"
  `include "hbmc_regs.svh"
  `include "channel_proxy.svh"

endpackage
