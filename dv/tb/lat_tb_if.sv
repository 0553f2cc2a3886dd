// Bench port bundle
interface lat_pmc_if
  import lat_cfg_pkg::*;
  import lat_pkg::*;
();

  logic                             clk;
  logic                             rst_n;

  // APB4
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic        [        13:0]       paddr;
  logic        [        31:0]       pwdata;
  logic        [         3:0]       pstrb;
  logic        [         2:0]       pprot;
  logic        [        31:0]       prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  // Droop detectors
  drp_code_t   [NCLUSTER-1:0]       drp_code;

  // Core ports
  thr_level_t  [   NCORE-1:0]       core_thr_level;
  logic        [   NCORE-1:0]       core_thr_update;
  pstate_t     [   NCORE-1:0]       core_pstate;
  logic        [   NCORE-1:0]       core_pstate_update;
  logic        [   NCORE-1:0]       core_epoch;

  // Telemetry
  logic        [   NCORE-1:0]       tlm_valid;
  logic        [   NCORE-1:0][31:0] tlm_data;
  logic        [   NCORE-1:0]       core_pg;
  issue_rate_t [   NCORE-1:0]       issue_rate;

  // Regulators and PLLs
  logic        [      NV-1:0]       vreg_req;
  vcode_t      [      NV-1:0]       vreg_code;
  logic        [      NV-1:0]       vreg_ack;
  logic        [      NF-1:0]       pll_req;
  fcode_t      [      NF-1:0]       pll_code;
  logic        [      NF-1:0]       pll_ack;

  // Sensors
  logic        [   NRAIL-1:0]       cur_valid;
  cur_code_t   [   NRAIL-1:0]       cur_sample;
  logic        [NCLUSTER-1:0]       therm_valid;
  therm_code_t [NCLUSTER-1:0]       therm_code;

endinterface
