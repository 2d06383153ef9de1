// ============================================================================
// acl_env_pkg.sv: bus-functional models and scoreboard
// ============================================================================

package acl_env_pkg;

  import acl_tb_pkg::*;
  import acl_model_pkg::*;

  `include "acl_lk_src.svh"
  `include "acl_sinks.svh"
  `include "acl_cmd_master.svh"
  `include "acl_axil_master.svh"
  `include "acl_err_model.svh"
  `include "acl_scoreboard.svh"
  `include "acl_env.svh"
  `include "acl_cases.svh"
  `include "acl_directed.svh"

endpackage
