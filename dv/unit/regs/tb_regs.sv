// Register block and timebase unit bench
`include "lat_unit_tb.svh"

module tb_regs;
  import lat_cfg_pkg::*;
  import lat_pkg::*;

  localparam int MAX_CYCLES = 60000;

  // Room for 65,535 pulses of every counter and for a long-window commit
  localparam int WARN_MAX_CYCLES = MAX_CYCLES + 70000;

  typedef logic [13:0] addr_t;

  // Register addresses from the register map
  localparam addr_t ID = 14'h000;
  localparam addr_t LIM_COMMIT = 14'h004;
  localparam addr_t LIM_PENDING = 14'h008;
  localparam addr_t LOCK = 14'h00C;
  localparam addr_t TIMEBASE_LO = 14'h010;
  localparam addr_t TIMEBASE_HI = 14'h014;
  localparam addr_t WIN_SHORT_LAST_LO = 14'h018;
  localparam addr_t WIN_SHORT_NEXT_LO = 14'h020;
  localparam addr_t WIN_SHORT_NEXT_HI = 14'h024;
  localparam addr_t WIN_LONG_LAST_LO = 14'h028;
  localparam addr_t WIN_LONG_NEXT_LO = 14'h030;
  localparam addr_t BUILD_ID = 14'h038;
  localparam addr_t IRQ_STATUS = 14'h040;
  localparam addr_t IRQ_ENABLE = 14'h044;
  localparam addr_t TLM_MISSING_LO = 14'h050;
  localparam addr_t TLM_MISSING_HI = 14'h054;
  localparam addr_t TLM_OOS_LO = 14'h058;
  localparam addr_t TLM_OOS_HI = 14'h05C;
  localparam addr_t RESULT_STATUS = 14'h060;
  localparam addr_t CAP_INTEG_LO = 14'h09C;
  localparam addr_t CAP_INTEG_HI = 14'h0A0;
  localparam addr_t CAP_HEADROOM = 14'h0A4;
  localparam addr_t ALLOC_FLOOR_SUM_MW = 14'h0AC;
  localparam addr_t ALLOC_STATUS = 14'h0B0;
  localparam addr_t LIM_FAST_MW = 14'h100;
  localparam addr_t LIM_SHORT_MW = 14'h104;
  localparam addr_t LIM_LONG_MW = 14'h108;
  localparam addr_t LIM_ENABLE = 14'h10C;
  localparam addr_t WIN_SHORT_LEN = 14'h110;
  localparam addr_t WIN_LONG_LEN = 14'h114;
  localparam addr_t AVG_SHORT_SHIFT = 14'h118;
  localparam addr_t AVG_LONG_SHIFT = 14'h11C;
  localparam addr_t CAP_KP = 14'h120;
  localparam addr_t CAP_KI = 14'h124;
  localparam addr_t CAP_MIN_MW = 14'h128;
  localparam addr_t CAP_MAX_MW = 14'h12C;
  localparam addr_t CAP_GAIN = 14'h180;
  localparam addr_t EST_WEIGHT = 14'h200;
  localparam addr_t ALLOC_WEIGHT = 14'h600;
  localparam addr_t ALLOC_FLOOR_MW = 14'h700;
  localparam addr_t ALLOC_CEIL_MW = 14'h800;
  localparam addr_t ALLOC_TARGET = 14'hA00;
  localparam addr_t DVFS_VF = 14'hB80;
  localparam addr_t DVFS_CTRL = 14'hBC0;
  localparam addr_t DVFS_VREG_TIMEOUT = 14'hBC8;
  localparam addr_t DVFS_REQ_GAP = 14'hBD0;
  localparam addr_t DVFS_STATUS = 14'hBD4;
  localparam addr_t DVFS_VREG_ERR_LO = 14'hBD8;
  localparam addr_t DRP_THRESH = 14'hE00;
  localparam addr_t DRP_RELEASE_DWELL = 14'hE48;
  localparam addr_t DRP_SEV_DEPTH = 14'hE50;
  localparam addr_t DRP_EVENT_LOG = 14'hEC0;
  localparam addr_t DRP_EVENT_TS_LO = 14'hEC4;
  localparam addr_t DRP_EVENT_TS_HI = 14'hEC8;
  localparam addr_t DRP_EVENT_DROPPED = 14'hECC;
  localparam addr_t DRP_EVENT_COUNT = 14'hED0;
  localparam addr_t ALLOC_MANUAL = 14'h138;
  localparam addr_t CT_CUR_LIMIT = 14'hF00;
  localparam addr_t CT_TRIP_COUNT = 14'hF10;
  localparam addr_t CT_CUR_LEVEL = 14'hF18;
  localparam addr_t CT_THERM_LIMIT = 14'hF40;

  // Early droop warning page
  localparam addr_t WARN_CTRL = 14'h1000;
  localparam addr_t WARN_SCOPE = 14'h1004;
  localparam addr_t WARN_LEVEL = 14'h1008;
  localparam addr_t WARN_SHIFT = 14'h100C;
  localparam addr_t WARN_HOLD = 14'h1010;
  localparam addr_t WARN_BLANK = 14'h1014;
  localparam addr_t WARN_WINDOW = 14'h1018;
  localparam addr_t WARN_THRESH = 14'h1040;
  localparam addr_t WARN_TRIPPED = 14'h1080;
  localparam addr_t WARN_AVG = 14'h10C0;
  localparam addr_t WARN_COUNT = 14'h1100;
  localparam addr_t WARN_HIT = 14'h1140;
  localparam addr_t DRP_UNWARNED = 14'h1180;

  // Voltage guardband page
  localparam addr_t GB_CTRL = 14'h1400;
  localparam addr_t GB_PERIOD = 14'h1404;
  localparam addr_t GB_HIGH = 14'h1408;
  localparam addr_t GB_LOW = 14'h140C;
  localparam addr_t GB_CALM = 14'h1410;
  localparam addr_t GB_SEVERE = 14'h1414;
  localparam addr_t GB_MIN = 14'h1418;
  localparam addr_t GB_MAX = 14'h141C;
  localparam addr_t GB_STEP = 14'h1420;
  localparam addr_t GB_PERIOD_LEFT = 14'h1424;
  localparam addr_t GB_SEVERE_FLAGS = 14'h1428;
  localparam addr_t GB_LEVELS = 14'h142C;
  localparam addr_t GB_VLEVELS = 14'h1430;
  localparam addr_t GB_COUNT = 14'h1440;
  localparam addr_t GB_CALM_COUNT = 14'h1480;
  localparam addr_t GB_RAISES = 14'h14C0;
  localparam addr_t GB_LOWERS = 14'h1500;
  localparam addr_t GB_EST_SCALE = 14'h1600;
  localparam addr_t ALLOC_VSQ_GB = 14'h1700;
  localparam addr_t ALLOC_VSQ = 14'hB40;

  localparam int IRQ_TLM_MISSING = 0;
  localparam int IRQ_TLM_OOS = 1;
  localparam int IRQ_FLOOR_LIMIT = 4;
  localparam int IRQ_DVFS_ERR = 5;
  localparam int IRQ_DRP_CROSS = 9;
  localparam int IRQ_EVT_OVERFLOW = 10;
  localparam int IRQ_WARN_TRIP = 11;
  localparam int IRQ_GB_MAX_RAISE = 12;

  // Clock and reset
  logic                          clk;
  logic                          rst_n;
  int                            cycle;
  int                            errors;

  // APB
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  addr_t                         paddr;
  logic         [          31:0] pwdata;
  logic         [           3:0] pstrb;
  logic         [           2:0] pprot;
  logic         [          31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  // Timebase
  timebase_t                     timebase;
  epoch_cycle_t                  epoch_cycle;
  logic                          epoch_start;
  logic                          short_boundary;
  logic                          long_boundary;
  timebase_t                     short_last;
  timebase_t                     long_last;
  timebase_t                     short_next;
  timebase_t                     long_next;

  // Settings
  drp_cfg_t                      drp_cfg;
  warn_cfg_t                     warn_cfg;
  ct_cfg_t                       ct_cfg;
  avg_cfg_t                      avg_cfg;
  win_cfg_t                      win_cfg;
  cap_cfg_t                      cap_cfg;
  est_cfg_t                      est_cfg;
  alloc_cfg_t                    alloc_cfg;
  dvfs_cfg_t                     dvfs_cfg;
  logic         [        NV-1:0] vreg_err_clr;
  logic         [        NF-1:0] pll_err_clr;
  gb_cfg_t                       gb_cfg;
  gb_step_t                      gb_step;
  gb_scale_tab_t                 gb_scale;
  gb_vsq_tab_t                   gb_vsq;

  // Unit status driven by the bench
  logic         [  NCLUSTER-1:0] drp_cross;
  logic         [  NCLUSTER-1:0] drp_tripped;
  thr_lane_t                     grp_level;
  logic         [     NRAIL-1:0] cur_trip;
  logic         [     NRAIL-1:0] cur_hold;
  cur_code_t    [     NRAIL-1:0] cur_latest;
  therm_code_t  [  NCLUSTER-1:0] therm_latest;
  logic         [  NCLUSTER-1:0] therm_over;
  logic         [     NCORE-1:0] tlm_missing;
  logic         [     NCORE-1:0] tlm_oos;
  integ_t                        cap_integ;
  headroom_t                     cap_headroom;
  logic                          dvfs_busy;
  logic         [        NV-1:0] vreg_err;
  logic         [        NF-1:0] pll_err;
  logic         [  NCLUSTER-1:0] warn_flag;
  warn_avg_t    [  NCLUSTER-1:0] warn_fast;
  warn_avg_t    [  NCLUSTER-1:0] warn_slow;
  logic         [  NCLUSTER-1:0] warn_trip_evt;
  logic         [  NCLUSTER-1:0] warn_hit_evt;
  logic         [  NCLUSTER-1:0] warn_unwarned_evt;
  gb_level_t    [  NCLUSTER-1:0] gb_level;
  gb_level_t    [        NV-1:0] gb_vlevel;
  gb_count_t    [  NCLUSTER-1:0] gb_count;
  gb_calm_t     [  NCLUSTER-1:0] gb_calm;
  logic         [  NCLUSTER-1:0] gb_severe;
  logic         [           8:0] gb_period_left;
  logic         [  NCLUSTER-1:0] gb_raise_evt;
  logic         [  NCLUSTER-1:0] gb_lower_evt;
  logic                          gb_max_evt;
  logic                          alloc_valid;
  pstate_t      [        NA-1:0] alloc_target;
  mw_t                           alloc_floor_sum;
  logic                          alloc_floor_limit;

  // Event log between the bench and the register block
  drp_code_t    [  NCLUSTER-1:0] evt_code;
  timebase_t                     evt_time;
  logic                          evt_pop;
  logic                          evt_drop_clear;
  drp_evt_t                      evt_head;
  evt_fill_t                     evt_fill;
  logic         [EVT_DROP_W-1:0] evt_dropped;
  logic                          evt_overflow;

  // Every setting at the outputs, to tell a change
  typedef struct packed {
    drp_cfg_t   drp;
    warn_cfg_t  warn;
    ct_cfg_t    ct;
    avg_cfg_t   avg;
    win_cfg_t   win;
    cap_cfg_t   cap;
    est_cfg_t   est;
    alloc_cfg_t alloc;
    dvfs_cfg_t  dvfs;
    gb_cfg_t    gb;
    gb_step_t   gb_step;
    gb_scale_tab_t gb_scale;
    gb_vsq_tab_t gb_vsq;
  } settings_t;

  settings_t settings;
  assign settings = {
    drp_cfg, warn_cfg, ct_cfg, avg_cfg, win_cfg, cap_cfg, est_cfg, alloc_cfg, dvfs_cfg, gb_cfg,
    gb_step, gb_scale, gb_vsq
  };

  lat_timebase u_timebase (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_win_cfg       (win_cfg),
      .o_timebase      (timebase),
      .o_epoch_cycle   (epoch_cycle),
      .o_epoch_start   (epoch_start),
      .o_short_boundary(short_boundary),
      .o_long_boundary (long_boundary),
      .o_short_last    (short_last),
      .o_long_last     (long_last),
      .o_short_next    (short_next),
      .o_long_next     (long_next)
  );

  lat_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_timebase      (timebase),
      .i_epoch_start   (epoch_start),
      .i_short_boundary(short_boundary),
      .i_long_boundary (long_boundary),
      .i_short_last    (short_last),
      .i_long_last     (long_last),
      .i_short_next    (short_next),
      .i_long_next     (long_next),
      .o_drp_cfg       (drp_cfg),
      .o_warn_cfg      (warn_cfg),
      .o_ct_cfg        (ct_cfg),
      .o_avg_cfg       (avg_cfg),
      .o_win_cfg       (win_cfg),
      .o_cap_cfg       (cap_cfg),
      .o_est_cfg       (est_cfg),
      .o_alloc_cfg     (alloc_cfg),
      .o_dvfs_cfg      (dvfs_cfg),
      .o_vreg_err_clr  (vreg_err_clr),
      .o_pll_err_clr   (pll_err_clr),
      .o_gb_cfg        (gb_cfg),
      .o_gb_step       (gb_step),
      .o_gb_scale      (gb_scale),
      .o_gb_vsq        (gb_vsq),
      .i_drp_cross     (drp_cross),
      .i_drp_tripped   (drp_tripped),
      .i_grp_level     (grp_level),
      .i_warn          (warn_flag),
      .i_warn_fast     (warn_fast),
      .i_warn_slow     (warn_slow),
      .i_warn_trip_evt (warn_trip_evt),
      .i_warn_hit_evt  (warn_hit_evt),
      .i_warn_unwarned_evt(warn_unwarned_evt),
      .i_cur_trip      (cur_trip),
      .i_cur_hold      (cur_hold),
      .i_cur_latest    (cur_latest),
      .i_therm_latest  (therm_latest),
      .i_therm_over    (therm_over),
      .i_tlm_missing   (tlm_missing),
      .i_tlm_oos       (tlm_oos),
      .i_est_valid     (1'b0),
      .i_est_total_mw  ('0),
      .i_est_dyn_mw    ('0),
      .i_est_leak_mw   ('0),
      .i_avg_valid     (1'b0),
      .i_avg_fast_mw   ('0),
      .i_avg_short_mw  ('0),
      .i_avg_long_mw   ('0),
      .i_cap_valid     (1'b0),
      .i_grant_mw      ('0),
      .i_cap_integ     (cap_integ),
      .i_cap_headroom  (cap_headroom),
      .i_cap_bind      ('0),
      .i_cap_sat_hi    (1'b0),
      .i_cap_sat_lo    (1'b0),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_target  (alloc_target),
      .i_floor_sum     (alloc_floor_sum),
      .i_floor_limit   (alloc_floor_limit),
      .i_dvfs_busy     (dvfs_busy),
      .i_dvfs_vidx     ('0),
      .i_dvfs_fidx     ('0),
      .i_vreg_err      (vreg_err),
      .i_pll_err       (pll_err),
      .i_ack_unexpected(1'b0),
      .i_gb_level      (gb_level),
      .i_gb_vlevel     (gb_vlevel),
      .i_gb_count      (gb_count),
      .i_gb_calm       (gb_calm),
      .i_gb_severe     (gb_severe),
      .i_gb_period_left(gb_period_left),
      .i_gb_raise_evt  (gb_raise_evt),
      .i_gb_lower_evt  (gb_lower_evt),
      .i_gb_max_evt    (gb_max_evt),
      .o_evt_pop       (evt_pop),
      .o_evt_drop_clear(evt_drop_clear),
      .i_evt_head      (evt_head),
      .i_evt_fill      (evt_fill),
      .i_evt_dropped   (evt_dropped),
      .i_evt_overflow  (evt_overflow)
  );

  lat_evt_log u_evt_log (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cross     (drp_cross),
      .i_code      (evt_code),
      .i_time      (evt_time),
      .i_pop       (evt_pop),
      .i_drop_clear(evt_drop_clear),
      .o_head      (evt_head),
      .o_fill      (evt_fill),
      .o_dropped   (evt_dropped),
      .o_overflow  (evt_overflow)
  );

  // Generate the clock and count timebase cycles
  lat_unit_clock #(.HALF_PERIOD_PS(5)) u_clock (.o_clk(clk));

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // Check the timebase against the bench count
  always @(negedge clk) begin
    if (rst_n && timebase != 64'(cycle)) begin
      fail($sformatf("timebase %0d in cycle %0d", timebase, cycle));
    end
    if (rst_n && (epoch_start != (cycle % 1024 == 0))) begin
      fail($sformatf("epoch start %0b in cycle %0d", epoch_start, cycle));
    end
  end

  // Stop a hung test
  longint watchdog_limit = MAX_CYCLES;
  lat_unit_watchdog u_watchdog (
      .i_clk  (clk),
      .i_limit(watchdog_limit),
      .o_cycle()
  );

  function automatic void fail(string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic void check(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s: seen 0x%08h, expected 0x%08h", what, seen, expected));
    end
  endfunction

  // Drive the APB pins of one phase, from a falling edge
  task automatic drive_setup(input logic write, input addr_t addr, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF, input logic [2:0] prot = 3'b001);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strobe;
    pprot   = prot;
  endtask

  task automatic drive_access();
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic drive_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
  endtask

  // APB request, served by the driver process below
  typedef struct {
    logic        write;
    addr_t       addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    logic [2:0]  prot;
    logic        expect_error;
    logic        check_data;
    logic [31:0] expected;
    string       what;
  } apb_request_t;

  apb_request_t apb;
  logic         apb_pending;
  logic [31:0]  apb_read_data;
  logic         apb_error;

  // Drive each request as one setup and one access phase, then check its response.
  // The transfer lives in one process so that Verilator does not inline it into every
  // call site, which kept the bench build at about 150 CPU seconds.
  initial begin
    apb_pending = 1'b0;
    forever begin
      wait (apb_pending);
      drive_setup(apb.write, apb.addr, apb.data, apb.strobe, apb.prot);
      #1;
      if (pready || pslverr) fail("response outside the access phase");
      drive_access();
      #1;
      if (rst_n && !pready) fail($sformatf("no pready at 0x%03h", apb.addr));
      apb_read_data = prdata;
      apb_error     = pslverr;
      drive_idle();

      // Check the response
      if (apb_error !== apb.expect_error) begin
        fail($sformatf("%s 0x%03h: pslverr %0b, expected %0b", apb.write ? "write" : "read",
                       apb.addr, apb_error, apb.expect_error));
      end
      if (!apb.write && apb_error && apb_read_data !== '0) begin
        fail($sformatf("read 0x%03h: data on an error", apb.addr));
      end
      if (apb.check_data) check(apb.what, apb_read_data, apb.expected);
      apb_pending = 1'b0;
    end
  end

  // Serve one request and wait for its end, setup phase in the current cycle
  task automatic request(input logic write, input addr_t addr, input logic [31:0] data,
                         input logic [3:0] strobe, input logic [2:0] prot,
                         input logic expect_error, input logic check_data = 1'b0,
                         input logic [31:0] expected = '0, input string what = "");
    apb = '{write, addr, data, strobe, prot, expect_error, check_data, expected, what};
    apb_pending = 1'b1;
    wait (!apb_pending);
  endtask

  task automatic write_reg(input addr_t addr, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF,
                           input logic [2:0] prot = 3'b001);
    request(1'b1, addr, data, strobe, prot, expect_error);
  endtask

  task automatic read_reg(input addr_t addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    request(1'b0, addr, '0, 4'h0, 3'b000, expect_error);
    data = apb_read_data;
  endtask

  task automatic expect_reg(input string what, input addr_t addr,
                            input logic [31:0] expected);
    request(1'b0, addr, '0, 4'h0, 3'b000, 1'b0, 1'b1, expected, what);
  endtask

  // Wait for the falling edge in a given timebase cycle
  task automatic wait_cycle(input int target);
    if (cycle > target) fail($sformatf("cycle %0d already passed", target));
    while (cycle < target) @(negedge clk);
  endtask

  // Wait for the cycle after the next epoch boundary
  task automatic wait_next_epoch();
    wait_cycle((cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES + 1);
  endtask

  // Seed the random stimulus from +SEED
  function automatic int unsigned seed_stimulus();
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    return seed;
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset values of a sample of registers
  task automatic test_reset();
    logic [31:0] data;
    $display("[%0d] reset values", cycle);
    read_reg(ID, data);
    if (cycle != 2) fail("first read did not start in cycle 0");
    check("ID", data, 32'h4C41_5401);
    expect_reg("LIM_PENDING", LIM_PENDING, 0);
    expect_reg("LIM_FAST_MW", LIM_FAST_MW, 200000);
    expect_reg("LIM_SHORT_MW", LIM_SHORT_MW, 180000);
    expect_reg("LIM_LONG_MW", LIM_LONG_MW, 160000);
    expect_reg("LIM_ENABLE", LIM_ENABLE, 32'h7);
    expect_reg("WIN_SHORT_LEN", WIN_SHORT_LEN, 4);
    expect_reg("WIN_LONG_LEN", WIN_LONG_LEN, 16);
    expect_reg("AVG_SHORT_SHIFT", AVG_SHORT_SHIFT, 1);
    expect_reg("AVG_LONG_SHIFT", AVG_LONG_SHIFT, 3);
    expect_reg("CAP_KP", CAP_KP, 32'h1400);
    expect_reg("CAP_KI", CAP_KI, 32'h0600);
    expect_reg("CAP_MIN_MW", CAP_MIN_MW, 0);
    expect_reg("CAP_MAX_MW", CAP_MAX_MW, 32'hFFFFF);
    expect_reg("WIN_SHORT_NEXT_LO", WIN_SHORT_NEXT_LO, 4096);
    expect_reg("WIN_SHORT_NEXT_HI", WIN_SHORT_NEXT_HI, 0);
    expect_reg("WIN_LONG_NEXT_LO", WIN_LONG_NEXT_LO, 16384);
    expect_reg("WIN_LONG_LAST_LO", WIN_LONG_LAST_LO, 0);
    expect_reg("IRQ_ENABLE", IRQ_ENABLE, 0);
    expect_reg("IRQ_STATUS", IRQ_STATUS, 0);
    for (int i = 0; i < NLIMIT; i++) begin
      expect_reg($sformatf("CAP_GAIN(%0d)", i), CAP_GAIN + 12'(4 * i), 32'h0100);
    end
    expect_reg("EST_WEIGHT(127)", EST_WEIGHT + 12'(4 * 127), 0);
    for (int k = 0; k < NA; k++) begin
      expect_reg($sformatf("ALLOC_WEIGHT(%0d)", k), ALLOC_WEIGHT + 12'(4 * k), 128);
      expect_reg($sformatf("ALLOC_CEIL_MW(%0d)", k), ALLOC_CEIL_MW + 12'(4 * k), 32'hFFFF);
    end
    for (int q = 0; q < NPSTATE; q++) begin
      expect_reg($sformatf("DVFS_VF(%0d)", q), DVFS_VF + 12'(4 * q),
                 ((32'h50 + 8 * q) << 8) | (32'h40 + 12 * q));
    end
    expect_reg("DVFS_CTRL", DVFS_CTRL, 0);
    expect_reg("DVFS_VREG_TIMEOUT", DVFS_VREG_TIMEOUT, 2000);
    expect_reg("DVFS_REQ_GAP", DVFS_REQ_GAP, 300);
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg($sformatf("DRP_THRESH(%0d)", k), DRP_THRESH + 12'(4 * k), 32'h2420);
      expect_reg($sformatf("CT_THERM_LIMIT(%0d)", k), CT_THERM_LIMIT + 12'(4 * k), 32'h3FF);
    end
    for (int i = 0; i < 6; i++) begin
      expect_reg($sformatf("DRP_SEV_DEPTH(%0d)", i), DRP_SEV_DEPTH + 12'(4 * i), 4 * (i + 1));
    end
    expect_reg("DRP_RELEASE_DWELL", DRP_RELEASE_DWELL, 16);
    expect_reg("CT_CUR_LIMIT(3)", CT_CUR_LIMIT + 12'd12, 32'hFFF);
    expect_reg("CT_TRIP_COUNT", CT_TRIP_COUNT, 3);
    expect_reg("CT_CUR_LEVEL", CT_CUR_LEVEL, 4);

    // Check that the settings reach the units
    check("drp_cfg trip", 32'(drp_cfg.trip[15]), 32'h20);
    check("drp_cfg rearm", 32'(drp_cfg.rearm[0]), 32'h24);
    check("ct_cfg release", 32'(ct_cfg.release_count), 2);
    check("win_cfg short", 32'(win_cfg.short_len), 4);
    check("avg_cfg long", 32'(avg_cfg.long_shift), 3);
    check("cap_cfg long", 32'(cap_cfg.limit_mw[2]), 160000);
    check("alloc_cfg manual", 32'(alloc_cfg.manual), 0);
    check("est_cfg scale", 32'(est_cfg.dyn_scale), 0);
    check("dvfs_cfg boot", 32'(dvfs_cfg.boot_pstate), 0);
  endtask

  // Build identification word, its refused writes and the read right after reset
  task automatic test_build_id();
    logic [31:0] expected;
    logic [31:0] data;
    logic        irq_before;
    settings_t   settings_before;
    expected = BUILD_VARIANT == VARIANT_IVR ? 32'h9140_4040 : 32'h1104_1040;

    // Read in the first cycle after reset
    $display("[%0d] BUILD_ID in the first cycle after reset, expecting 0x%08h", cycle, expected);
    read_reg(BUILD_ID, data);
    if (cycle != 2) fail("first read did not start in cycle 0");
    check("BUILD_ID after reset", data, expected);
    read_reg(BUILD_ID + 12'd4, data, 1'b1);

    // Write it and check that nothing changed
    $display("[%0d] writes to BUILD_ID", cycle);
    irq_before      = irq;
    settings_before = settings;
    write_reg(BUILD_ID, ~expected, 1'b1);
    write_reg(BUILD_ID, 32'h0, 1'b1, 4'b0001);
    write_reg(BUILD_ID, 32'hFFFF_FFFF, 1'b1, 4'hF, 3'b000);
    expect_reg("BUILD_ID after writes", BUILD_ID, expected);
    expect_reg("pending unchanged", LIM_PENDING, 0);
    expect_reg("lock unchanged", LOCK, 0);
    expect_reg("interrupts unchanged", IRQ_STATUS, 0);
    expect_reg("ID unchanged", ID, 32'h4C41_5401);
    if (irq !== irq_before) fail("interrupt changed by a BUILD_ID write");
    if (settings !== settings_before) fail("a setting changed by a BUILD_ID write");

    // Read again in the first cycle after a second reset
    $display("[%0d] BUILD_ID after a second reset", cycle);
    do_reset();
    read_reg(BUILD_ID, data);
    if (cycle != 2) fail("read after the second reset did not start in cycle 0");
    check("BUILD_ID after the second reset", data, expected);
  endtask

  // Byte strobes on direct and shadowed registers
  task automatic test_strobe();
    $display("[%0d] byte strobes", cycle);
    write_reg(DRP_RELEASE_DWELL, 32'hABCD, 1'b0, 4'b0001);
    expect_reg("dwell lane 0", DRP_RELEASE_DWELL, 32'h00CD);
    write_reg(DRP_RELEASE_DWELL, 32'h1200, 1'b0, 4'b0010);
    expect_reg("dwell lane 1", DRP_RELEASE_DWELL, 32'h12CD);
    write_reg(DRP_RELEASE_DWELL, 32'hFFFF_FFFF, 1'b0, 4'b1100);
    expect_reg("dwell upper lanes", DRP_RELEASE_DWELL, 32'h12CD);
    write_reg(DRP_THRESH + 12'd20, 32'h2A);
    expect_reg("DRP_THRESH(5)", DRP_THRESH + 12'd20, 32'h002A);
    check("trip 5", 32'(drp_cfg.trip[5]), 32'h2A);
    check("rearm 5", 32'(drp_cfg.rearm[5]), 0);
    write_reg(DRP_THRESH + 12'd20, 32'h3F00, 1'b0, 4'b0010);
    expect_reg("DRP_THRESH(5) lane 1", DRP_THRESH + 12'd20, 32'h3F2A);
    write_reg(DRP_THRESH + 12'd20, 32'hFFFF_FFFF);
    expect_reg("DRP_THRESH(5) bits", DRP_THRESH + 12'd20, 32'h3F3F);
    write_reg(LIM_FAST_MW, 32'h0001_2345, 1'b0, 4'b0100);
    expect_reg("fast limit before commit", LIM_FAST_MW, 200000);
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    expect_reg("fast limit lane 2", LIM_FAST_MW, 32'h0001_0D40);
    expect_reg("pending cleared", LIM_PENDING, 32'b110);
  endtask

  // Each refused transfer, with no state change
  task automatic test_errors();
    logic [31:0] data;
    $display("[%0d] refused transfers", cycle);
    read_reg(12'hED4, data, 1'b1);
    read_reg(12'hEFC, data, 1'b1);
    read_reg(12'hF98, data, 1'b1);
    read_reg(12'h0FC, data, 1'b1);
    write_reg(12'hED4, 1, 1'b1);
    write_reg(DRP_EVENT_TS_LO, 1, 1'b1);
    write_reg(DRP_EVENT_LOG, 1, 1'b1);
    write_reg(DRP_EVENT_COUNT, 1, 1'b1);
    if (NA < 64) begin
      read_reg(ALLOC_WEIGHT + 12'(4 * NA), data, 1'b1);
      write_reg(ALLOC_WEIGHT + 12'(4 * NA), 5, 1'b1);
    end

    $display("[%0d] unprivileged and read-only writes", cycle);
    write_reg(DRP_RELEASE_DWELL, 77, 1'b1, 4'hF, 3'b000);
    write_reg(DRP_RELEASE_DWELL, 77, 1'b1, 4'hF, 3'b110);
    expect_reg("dwell unchanged", DRP_RELEASE_DWELL, 16);
    write_reg(ID, 0, 1'b1);
    write_reg(DVFS_STATUS, 0, 1'b1);
    write_reg(LIM_PENDING, 7, 1'b1);
    write_reg(TIMEBASE_LO, 0, 1'b1);
    expect_reg("pending unchanged", LIM_PENDING, 0);

    $display("[%0d] VF table lock", cycle);
    write_reg(DVFS_VF + 12'd12, 32'h7766);
    expect_reg("VF(3) written", DVFS_VF + 12'd12, 32'h7766);
    write_reg(DVFS_CTRL, 1);
    write_reg(DVFS_VF + 12'd12, 32'h1111, 1'b1);
    expect_reg("VF(3) kept while enabled", DVFS_VF + 12'd12, 32'h7766);
    write_reg(DVFS_CTRL, 0);
    dvfs_busy = 1'b1;
    write_reg(DVFS_VF + 12'd12, 32'h2222, 1'b1);
    expect_reg("VF(3) kept while busy", DVFS_VF + 12'd12, 32'h7766);
    dvfs_busy = 1'b0;
    vreg_err[NV-1] = 1'b1;
    write_reg(DVFS_VF + 12'd12, 32'h4444, 1'b1);
    expect_reg("VF(3) kept on a regulator error", DVFS_VF + 12'd12, 32'h7766);
    vreg_err   = '0;
    pll_err[0] = 1'b1;
    write_reg(DVFS_VF + 12'd12, 32'h5555, 1'b1);
    expect_reg("VF(3) kept on a PLL error", DVFS_VF + 12'd12, 32'h7766);
    pll_err = '0;
    write_reg(DVFS_VF + 12'd12, 32'h3333);
    expect_reg("VF(3) after idle", DVFS_VF + 12'd12, 32'h3333);
    check("vf in dvfs_cfg", 32'(dvfs_cfg.vf[3]), 32'h3333);

    $display("[%0d] zero window length", cycle);
    write_reg(WIN_SHORT_LEN, 0, 1'b1);
    write_reg(WIN_LONG_LEN, 32'h100, 1'b1);
    write_reg(WIN_SHORT_LEN, 32'h0000_0300, 1'b0, 4'b0010);
    expect_reg("pending still clear", LIM_PENDING, 0);

    $display("[%0d] shadow write while pending", cycle);
    write_reg(CAP_KP, 32'h0900);
    write_reg(LIM_COMMIT, 1);
    expect_reg("pending set", LIM_PENDING, 7);
    write_reg(CAP_KP, 32'h0A00, 1'b1);
    write_reg(EST_WEIGHT, 32'h0123, 1'b1);
    write_reg(LIM_SHORT_MW, 1000, 1'b1);
    write_reg(LIM_LONG_MW, 1000, 1'b1);
    write_reg(WIN_LONG_LEN, 8, 1'b1);
    write_reg(DRP_RELEASE_DWELL, 40);
    expect_reg("direct write while pending", DRP_RELEASE_DWELL, 40);
    wait_next_epoch();
    expect_reg("committed Kp", CAP_KP, 32'h0900);
    expect_reg("weight not written", EST_WEIGHT, 0);
    expect_reg("epoch applied", LIM_PENDING, 32'b110);
    wait_cycle(8193);
    expect_reg("short length committed", WIN_SHORT_LEN, 4);
    expect_reg("short limit kept", LIM_SHORT_MW, 180000);
    wait_cycle(16385);
    expect_reg("long limit kept", LIM_LONG_MW, 160000);
    expect_reg("all applied", LIM_PENDING, 0);

    $display("[%0d] access whose setup phase is in reset", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    drive_setup(1'b1, DRP_RELEASE_DWELL, 32'd99);
    #1;
    if (pready) fail("pready in reset");
    drive_access();
    #1;
    if (pready) fail("pready in reset access");
    drive_idle();
    @(negedge clk);
    drive_setup(1'b1, DRP_RELEASE_DWELL, 32'd99);
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (!pready || !pslverr) fail("access after a setup in reset was not refused");
    drive_idle();
    expect_reg("dwell after reset", DRP_RELEASE_DWELL, 16);
  endtask

  // Commit rules at the window boundaries
  task automatic test_commit();
    $display("[%0d] commit in the boundary cycle", cycle);
    write_reg(LIM_LONG_MW, 250000);
    write_reg(WIN_SHORT_LEN, 2);

    // Put the LIM_COMMIT access phase on cycle 16384, a boundary of every group
    wait_cycle(16383);
    write_reg(LIM_COMMIT, 1);
    expect_reg("pending after boundary commit", LIM_PENDING, 7);
    expect_reg("long limit not applied", LIM_LONG_MW, 160000);
    write_reg(LIM_LONG_MW, 111, 1'b1);
    expect_reg("short next from old length", WIN_SHORT_NEXT_LO, 20480);

    // Read the active value around the epoch boundary
    wait_cycle(17408);
    expect_reg("epoch pending in boundary setup", LIM_PENDING, 7);
    expect_reg("epoch applied after boundary", LIM_PENDING, 32'b110);

    // The short group applies at 20480, the new length sets 22528
    wait_cycle(20480);
    expect_reg("short length in boundary cycle", WIN_SHORT_LEN, 4);
    expect_reg("short length after boundary", WIN_SHORT_LEN, 2);
    wait_cycle(20490);
    expect_reg("short next", WIN_SHORT_NEXT_LO, 22528);
    expect_reg("short last", WIN_SHORT_LAST_LO, 20480);

    // The long group waits for 32768
    wait_cycle(32766);
    expect_reg("long limit before", LIM_LONG_MW, 160000);
    wait_cycle(32768);
    expect_reg("long limit in boundary setup", LIM_LONG_MW, 160000);
    check("long limit at the unit", 32'(cap_cfg.limit_mw[2]), 250000);
    expect_reg("long limit after", LIM_LONG_MW, 250000);
    expect_reg("all applied", LIM_PENDING, 0);

    $display("[%0d] commit while pending lands on the boundary", cycle);
    write_reg(CAP_KI, 32'h0123);
    write_reg(LIM_COMMIT, 1);
    wait_cycle(33791);
    write_reg(LIM_COMMIT, 1);
    expect_reg("Ki applied", CAP_KI, 32'h0123);
    expect_reg("epoch not re-armed", LIM_PENDING, 32'b110);
  endtask

  // Boundary strobes follow the committed lengths
  int short_seen[$];
  int long_seen [$];

  always @(negedge clk) begin
    if (rst_n && short_boundary) short_seen.push_back(cycle);
    if (rst_n && long_boundary) long_seen.push_back(cycle);
  end

  task automatic check_boundaries();
    int short_expected[$] = '{
        4096,
        8192,
        12288,
        16384,
        20480,
        22528,
        24576,
        26624,
        28672,
        30720,
        32768,
        34816
    };
    int long_expected[$] = '{16384, 32768};
    $display("[%0d] boundary strobes", cycle);
    foreach (short_expected[i]) begin
      if (i >= short_seen.size() || short_seen[i] != short_expected[i]) begin
        fail($sformatf("short boundary %0d expected at %0d", i, short_expected[i]));
      end
    end
    if (short_seen.size() != short_expected.size()) fail("extra short boundary");
    foreach (long_expected[i]) begin
      if (i >= long_seen.size() || long_seen[i] != long_expected[i]) begin
        fail($sformatf("long boundary %0d expected at %0d", i, long_expected[i]));
      end
    end
    if (long_seen.size() != long_expected.size()) fail("extra long boundary");
  endtask

  // Interrupts, sticky bits and error clears
  task automatic test_irq();
    logic [31:0] data;
    $display("[%0d] interrupt status", cycle);
    write_reg(IRQ_ENABLE, 1 << IRQ_DRP_CROSS);
    @(negedge clk);
    drp_cross[3] = 1'b1;
    @(negedge clk);
    drp_cross[3] = 1'b0;
    if (!irq) fail("irq not raised after a crossing");
    expect_reg("crossing status", IRQ_STATUS, 1 << IRQ_DRP_CROSS);

    // Clear in the same cycle as a new crossing, the set wins
    drive_setup(1'b1, IRQ_STATUS, 32'h7FF);
    drive_access();
    drp_cross = 16'h8000;
    drive_idle();
    drp_cross = '0;
    expect_reg("set wins", IRQ_STATUS, 1 << IRQ_DRP_CROSS);
    write_reg(IRQ_STATUS, 1 << IRQ_DRP_CROSS);
    @(negedge clk);
    if (irq) fail("irq still high after the clear");
    expect_reg("status cleared", IRQ_STATUS, 0);

    $display("[%0d] telemetry bitmaps", cycle);
    tlm_missing[40] = 1'b1;
    @(negedge clk);
    tlm_missing[40] = 1'b0;
    expect_reg("missing core 40", TLM_MISSING_HI, 32'h100);
    write_reg(TLM_MISSING_HI, 32'h100, 1'b0, 4'b1101);
    expect_reg("strobed-off clear", TLM_MISSING_HI, 32'h100);
    write_reg(TLM_MISSING_HI, 32'h100);
    expect_reg("missing cleared", TLM_MISSING_HI, 0);

    $display("[%0d] domain error clear", cycle);
    vreg_err[1] = 1'b1;
    @(negedge clk);
    expect_reg("error status", DVFS_VREG_ERR_LO, 32'h2);
    read_reg(IRQ_STATUS, data);
    check("DVFS_ERR raised", data & (1 << IRQ_DVFS_ERR), 1 << IRQ_DVFS_ERR);
    drive_setup(1'b1, DVFS_VREG_ERR_LO, 32'h2);
    #1;
    if (|vreg_err_clr) fail("clear in the setup phase");
    drive_access();
    #1;
    check("clear pulse", 32'(vreg_err_clr), 32'h2);
    vreg_err[1] = 1'b0;
    drive_idle();
    #1;
    if (|vreg_err_clr) fail("clear longer than one cycle");
    expect_reg("error cleared", DVFS_VREG_ERR_LO, 0);

    $display("[%0d] 64-bit reads", cycle);
    cap_integ = -34'sd5;
    expect_reg("integ low", CAP_INTEG_LO, 32'hFFFF_FFFB);
    cap_integ = 34'sd7;
    expect_reg("integ high held", CAP_INTEG_HI, 32'hFFFF_FFFF);
    cap_headroom = -24'sd2;
    expect_reg("headroom sign", CAP_HEADROOM, 32'hFFFF_FFFE);
    expect_reg("timebase low", TIMEBASE_LO, 32'(cycle));
    expect_reg("timebase high", TIMEBASE_HI, 0);
  endtask

  // Writable registers of the map, with their implemented bits and class
  typedef enum int {
    CLASS_DIRECT,
    CLASS_EPOCH,
    CLASS_SHORT,
    CLASS_LONG
  } reg_class_e;

  typedef struct {
    addr_t       addr;
    logic [31:0] bits;
    logic [31:0] reset;
    reg_class_e  klass;
    logic [31:0] shadow;
    logic [31:0] active;
  } map_entry_t;

  map_entry_t map[$];

  function automatic void add_reg(addr_t addr, logic [31:0] bits, logic [31:0] reset,
                                  reg_class_e klass);
    map_entry_t entry;
    entry.addr   = addr;
    entry.bits   = bits;
    entry.reset  = reset;
    entry.klass  = klass;
    entry.shadow = reset;
    entry.active = reset;
    map.push_back(entry);
  endfunction

  function automatic void add_table(addr_t base, int count, logic [31:0] bits,
                                    logic [31:0] reset, reg_class_e klass);
    for (int i = 0; i < count; i++) add_reg(base + 12'(4 * i), bits, reset, klass);
  endfunction

  // Build the map from the register tables of the specification
  function automatic void build_map();
    add_reg(IRQ_ENABLE, 32'h1FFF, 0, CLASS_DIRECT);
    add_reg(LIM_FAST_MW, 32'hFFFFF, 200000, CLASS_EPOCH);
    add_reg(LIM_SHORT_MW, 32'hFFFFF, 180000, CLASS_SHORT);
    add_reg(LIM_LONG_MW, 32'hFFFFF, 160000, CLASS_LONG);
    add_reg(LIM_ENABLE, 32'h7FFFFF, 7, CLASS_EPOCH);
    add_reg(WIN_SHORT_LEN, 32'hFF, 4, CLASS_SHORT);
    add_reg(WIN_LONG_LEN, 32'hFF, 16, CLASS_LONG);
    add_reg(AVG_SHORT_SHIFT, 32'hF, 1, CLASS_SHORT);
    add_reg(AVG_LONG_SHIFT, 32'hF, 3, CLASS_LONG);
    add_reg(CAP_KP, 32'hFFFF, 32'h1400, CLASS_EPOCH);
    add_reg(CAP_KI, 32'hFFFF, 32'h600, CLASS_EPOCH);
    add_reg(CAP_MIN_MW, 32'hFFFFF, 0, CLASS_EPOCH);
    add_reg(CAP_MAX_MW, 32'hFFFFF, 32'hFFFFF, CLASS_EPOCH);
    add_reg(12'h130, 32'hFFFF, 0, CLASS_EPOCH);
    add_reg(12'h134, 32'hFFFF, 0, CLASS_EPOCH);
    add_reg(12'h138, 32'h1, 0, CLASS_EPOCH);
    add_table(CAP_GAIN, NLIMIT, 32'hFFFF, 32'h100, CLASS_EPOCH);
    add_table(EST_WEIGHT, 128, 32'hFFF, 0, CLASS_EPOCH);
    add_table(12'h400, 128, 32'hFFFF, 0, CLASS_EPOCH);
    add_table(ALLOC_WEIGHT, NA, 32'hFF, 128, CLASS_EPOCH);
    add_table(ALLOC_FLOOR_MW, NA, 32'hFFFF, 0, CLASS_EPOCH);
    add_table(ALLOC_CEIL_MW, NA, 32'hFFFF, 32'hFFFF, CLASS_EPOCH);
    add_table(12'h900, NA, 32'hF, 0, CLASS_EPOCH);
    add_table(12'hB00, 16, 32'hFFFF, 0, CLASS_EPOCH);
    add_table(12'hB40, 16, 32'hFFFF, 0, CLASS_EPOCH);
    for (int q = 0; q < 16; q++) begin
      add_reg(DVFS_VF + 12'(4 * q), 32'hFFFF, ((32'h50 + 8 * q) << 8) | (32'h40 + 12 * q),
              CLASS_DIRECT);
    end
    add_reg(12'hBC4, 32'hF, 0, CLASS_DIRECT);
    add_reg(DVFS_VREG_TIMEOUT, 32'hFFFF, 2000, CLASS_DIRECT);
    add_reg(12'hBCC, 32'hFFFF, 2000, CLASS_DIRECT);
    add_reg(DVFS_REQ_GAP, 32'hFFFF, 300, CLASS_DIRECT);
    add_table(DRP_THRESH, 16, 32'h3F3F, 32'h2420, CLASS_DIRECT);
    add_reg(12'hE40, 32'h1, 0, CLASS_DIRECT);
    add_reg(12'hE44, 32'h1, 0, CLASS_DIRECT);
    add_reg(DRP_RELEASE_DWELL, 32'hFFFF, 16, CLASS_DIRECT);
    for (int i = 0; i < 6; i++)
    add_reg(DRP_SEV_DEPTH + 12'(4 * i), 32'h3F, 4 * (i + 1), CLASS_DIRECT);
    add_table(CT_CUR_LIMIT, 4, 32'hFFF, 32'hFFF, CLASS_DIRECT);
    add_reg(CT_TRIP_COUNT, 32'hF, 3, CLASS_DIRECT);
    add_reg(12'hF14, 32'hF, 2, CLASS_DIRECT);
    add_reg(CT_CUR_LEVEL, 32'h7, 4, CLASS_DIRECT);
    add_table(CT_THERM_LIMIT, 16, 32'h3FF, 32'h3FF, CLASS_DIRECT);
    add_reg(WARN_CTRL, 32'h1, 0, CLASS_DIRECT);
    add_reg(WARN_SCOPE, 32'h1, 0, CLASS_DIRECT);
    add_reg(WARN_LEVEL, 32'h7, 2, CLASS_DIRECT);
    add_reg(WARN_SHIFT, 32'h73, 32'h52, CLASS_DIRECT);
    add_reg(WARN_HOLD, 32'hFFF, 64, CLASS_DIRECT);
    add_reg(WARN_BLANK, 32'hFFF, 256, CLASS_DIRECT);
    add_reg(WARN_WINDOW, 32'hFFF, 128, CLASS_DIRECT);
    add_table(WARN_THRESH, 16, 32'h3F3F, 32'h0408, CLASS_DIRECT);
    add_reg(GB_CTRL, 32'h1, 0, CLASS_DIRECT);
    add_reg(GB_PERIOD, 32'hFF, 16, CLASS_DIRECT);
    add_reg(GB_HIGH, 32'hFF, 4, CLASS_DIRECT);
    add_reg(GB_LOW, 32'hFF, 0, CLASS_DIRECT);
    add_reg(GB_CALM, 32'hF, 4, CLASS_DIRECT);
    add_reg(GB_SEVERE, 32'h7, 0, CLASS_DIRECT);
    add_reg(GB_MIN, 32'h3, 0, CLASS_DIRECT);
    add_reg(GB_MAX, 32'h3, 0, CLASS_DIRECT);
    add_reg(GB_STEP, 32'h1F, 0, CLASS_DIRECT);
    add_table(GB_EST_SCALE, 48, 32'hFFF, 32'h400, CLASS_EPOCH);
    add_table(ALLOC_VSQ_GB, 48, 32'hFFFF, 0, CLASS_EPOCH);
  endfunction

  // Random writes to every writable register, checked against the map
  task automatic test_regmap();
    int unsigned        seed;
    logic        [31:0] data;
    logic        [31:0] mask;
    logic        [31:0] merged;
    logic        [ 3:0] strobe;
    int                 order  [$];
    bit                 refuse;
    seed = seed_stimulus();
    $display("[%0d] register map of %0d writable registers, seed %0d", cycle, map.size(), seed);

    // Write every register twice in a random order
    for (int pass = 0; pass < 2; pass++) begin
      order.delete();
      foreach (map[i]) order.push_back(i);
      order.shuffle();
      foreach (order[n]) begin
        int i = order[n];
        data = $urandom();
        strobe = 4'($urandom());
        mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
        merged = ((map[i].klass == CLASS_DIRECT ? map[i].active : map[i].shadow) & ~mask)
            | (data & mask);
        refuse = (map[i].addr == WIN_SHORT_LEN || map[i].addr == WIN_LONG_LEN) && merged[7:0] == '0;
        write_reg(map[i].addr, data, refuse, strobe);
        if (!refuse) begin
          if (map[i].klass == CLASS_DIRECT) map[i].active = merged & map[i].bits;
          else map[i].shadow = merged & map[i].bits;
        end
      end
      $display("[%0d] pass %0d written", cycle, pass);
    end

    // Read back: direct values, and the reset values of the active copies
    foreach (map[i]) begin
      read_reg(map[i].addr, data);
      check($sformatf("0x%03h before commit", map[i].addr), data, map[i].active);
    end

    // Commit and read the active copies after the long boundary
    write_reg(LIM_COMMIT, 1);
    foreach (map[i]) begin
      if (map[i].klass != CLASS_DIRECT) map[i].active = map[i].shadow;
    end
    wait_cycle(16385);
    expect_reg("all groups applied", LIM_PENDING, 0);
    foreach (map[i]) begin
      read_reg(map[i].addr, data);
      check($sformatf("0x%03h after commit", map[i].addr), data, map[i].active);
    end
    $display("[%0d] register map checked", cycle);
  endtask

  // Held table reads at the table block's ports, which no APB transfer shows
  // Read them by hierarchical name, because every accepted write follows a setup
  // phase that reloads them, so their reset value never reaches PRDATA or a write.
  task automatic expect_held(input string what, input logic [31:0] value,
                             input logic [31:0] base);
    check($sformatf("%s held value", what), u_regs.u_tables.o_value, value);
    check($sformatf("%s held base", what), u_regs.u_tables.o_base, base);
  endtask

  // Every estimator and allocator table entry: the read held from its setup phase,
  // zero after a reset and after a read that misses the tables
  task automatic test_read_hold();
    logic [31:0] written;
    logic [31:0] data;
    int          entries;
    $display("[%0d] held table reads", cycle);
    expect_held("first cycle after reset", 0, 0);
    entries = 0;
    foreach (map[i]) begin
      if (!(map[i].addr inside {12'h130, 12'h134, 12'h138, [12'h200 : 12'hB7C]})) continue;

      // Write the shadow copy and read the entry back
      written = (32'h5A5A_A5A5 ^ (32'(map[i].addr) * 32'h0001_0003)) & map[i].bits;
      if (written == map[i].reset) written = ~map[i].reset & map[i].bits;
      write_reg(map[i].addr, written);
      read_reg(map[i].addr, data);
      check($sformatf("0x%03h active copy", map[i].addr), data, map[i].reset);
      expect_held($sformatf("0x%03h", map[i].addr), map[i].reset, written);

      // Reset, then miss the tables
      do_reset();
      expect_held($sformatf("0x%03h after reset", map[i].addr), 0, 0);
      read_reg(ID, data);
      expect_held($sformatf("0x%03h after an ID read", map[i].addr), 0, 0);
      entries++;
    end
    $display("[%0d] %0d table entries checked", cycle, entries);
    if (entries == 0) fail("no table entry in the map");
  endtask

  // Lock bits: refusal per group, set-only, and what stays writable
  task automatic lock_refused(input string what, input int bit_index, input addr_t addr,
                              input logic [31:0] value);
    logic [31:0] old_value;
    logic [31:0] data;
    read_reg(addr, old_value);
    write_reg(LOCK, 32'(1) << bit_index);
    write_reg(addr, value, 1'b1);
    read_reg(addr, data);
    check({what, " kept under its lock"}, data, old_value);
  endtask

  task automatic test_lock();
    logic [31:0] data;
    $display("[%0d] commit made before the lock", cycle);
    write_reg(CAP_KP, 32'h0900);
    write_reg(LIM_COMMIT, 1);
    write_reg(LOCK, 32'h0000_0008);
    expect_reg("LOCK reads CAP", LOCK, 32'h8);
    write_reg(CAP_KP, 32'h0A00, 1'b1);
    wait_next_epoch();
    expect_reg("pending commit applied under the lock", CAP_KP, 32'h0900);
    check("Kp at the unit", 32'(cap_cfg.kp), 32'h0900);

    $display("[%0d] LIM_COMMIT under LOCK.LIM", cycle);
    write_reg(LOCK, 32'h0000_0004);
    write_reg(LIM_COMMIT, 1, 1'b1);
    expect_reg("pending flags unchanged", LIM_PENDING, 32'h6);
    write_reg(LIM_FAST_MW, 1000, 1'b1);
    write_reg(WIN_SHORT_LEN, 2, 1'b1);
    write_reg(AVG_LONG_SHIFT, 2, 1'b1);

    $display("[%0d] refusal per group", cycle);
    lock_refused("DRP_RELEASE_DWELL", 0, DRP_RELEASE_DWELL, 99);
    lock_refused("DRP_THRESH(2)", 0, DRP_THRESH + 12'd8, 32'h0101);
    lock_refused("DRP_SEV_DEPTH(0)", 0, DRP_SEV_DEPTH, 9);
    lock_refused("CT_TRIP_COUNT", 1, CT_TRIP_COUNT, 9);
    lock_refused("CT_THERM_LIMIT(4)", 1, CT_THERM_LIMIT + 12'd16, 5);
    lock_refused("CAP_GAIN(3)", 3, CAP_GAIN + 12'd12, 5);
    lock_refused("EST_WEIGHT(0)", 4, EST_WEIGHT, 5);
    lock_refused("ALLOC_MANUAL", 5, ALLOC_MANUAL, 1);
    lock_refused("ALLOC_CEIL_MW(1)", 5, ALLOC_CEIL_MW + 12'd4, 5);
    lock_refused("DVFS_REQ_GAP", 6, DVFS_REQ_GAP, 5);
    lock_refused("DVFS_VF(2)", 6, DVFS_VF + 12'd8, 32'h1111);
    lock_refused("DVFS_CTRL", 6, DVFS_CTRL, 1);
    expect_reg("all seven bits set", LOCK, 32'h7F);
    write_reg(LOCK, 0);
    expect_reg("a zero write keeps the bits", LOCK, 32'h7F);

    $display("[%0d] registers that stay writable", cycle);
    write_reg(IRQ_ENABLE, 1 << IRQ_EVT_OVERFLOW);
    expect_reg("IRQ_ENABLE under locks", IRQ_ENABLE, 1 << IRQ_EVT_OVERFLOW);
    write_reg(IRQ_STATUS, 32'h7FF);
    write_reg(TLM_MISSING_HI, 32'hFFFF_FFFF);
    write_reg(DVFS_VREG_ERR_LO, 1);
    write_reg(DRP_EVENT_DROPPED, 0);
    write_reg(LOCK, 32'h7F);
    write_reg(DRP_RELEASE_DWELL, 99, 1'b1, 4'hF, 3'b000);
    read_reg(DRP_RELEASE_DWELL, data);
    check("locked read served", data, 16);

    $display("[%0d] reset clears the locks", cycle);
    do_reset();
    expect_reg("LOCK after reset", LOCK, 0);
    write_reg(DRP_RELEASE_DWELL, 99);
    expect_reg("dwell written after reset", DRP_RELEASE_DWELL, 99);

    // Sweep every register of every group
    for (int bit_index = 0; bit_index < NLOCK; bit_index++) begin
      /*verilator unroll_disable*/
      lock_sweep(bit_index);
    end
  endtask

  // LIM writes around a commit that LOCK.LIM meets pending
  typedef struct {
    addr_t       addr;
    int          group;
    logic [31:0] committed;
    logic [31:0] refused;
  } lim_write_t;

  function automatic void lim_writes(ref lim_write_t writes[$]);
    writes = '{
        '{LIM_FAST_MW, 0, 150000, 1000},
        '{LIM_ENABLE, 0, 32'h5, 32'h2},
        '{LIM_SHORT_MW, 1, 140000, 2000},
        '{WIN_SHORT_LEN, 1, 2, 7},
        '{AVG_SHORT_SHIFT, 1, 2, 9},
        '{LIM_LONG_MW, 2, 130000, 3000},
        '{WIN_LONG_LEN, 2, 8, 3},
        '{AVG_LONG_SHIFT, 2, 4, 1}
    };
  endfunction

  // Try every LIM register under the lock, whole and in lane 0
  task automatic lim_refused(input lim_write_t writes[$]);
    foreach (writes[i]) begin
      write_reg(writes[i].addr, writes[i].refused, 1'b1);
      write_reg(writes[i].addr, ~writes[i].committed, 1'b1, 4'b0001);
    end
  endtask

  // Read the active copies of one group
  task automatic expect_lim_group(input string what, input lim_write_t writes[$], input int group);
    foreach (writes[i]) begin
      if (writes[i].group != group) continue;
      expect_reg($sformatf("0x%03h %s", writes[i].addr, what), writes[i].addr,
                 writes[i].committed);
    end
  endtask

  // Refused LIM writes leave the shadows that a pending commit loads
  // The lock is only cleared by a reset, which also resets the shadows, so the shadow
  // behind a refused write can only be seen through a group that was pending when the
  // lock was set. Those groups refuse the writes for both reasons.
  task automatic test_lock_pending();
    lim_write_t writes[$];
    lim_writes(writes);
    $display("[%0d] commit every LIM register, then LOCK.LIM", cycle);
    foreach (writes[i]) write_reg(writes[i].addr, writes[i].committed);
    write_reg(LIM_COMMIT, 1);
    write_reg(LOCK, 32'h4);
    expect_reg("all groups pending", LIM_PENDING, 7);

    $display("[%0d] refused writes while every group is pending", cycle);
    lim_refused(writes);
    write_reg(LIM_COMMIT, 1, 1'b1);
    wait_next_epoch();
    expect_reg("epoch group applied", LIM_PENDING, 32'b110);
    expect_lim_group("after the epoch boundary", writes, 0);
    check("fast limit at the unit", 32'(cap_cfg.limit_mw[0]), 150000);
    check("limit enables at the unit", 32'(cap_cfg.limit_en), 32'h5);

    $display("[%0d] refused writes while the window groups are pending", cycle);
    lim_refused(writes);
    wait_cycle(4097);
    expect_reg("short group applied", LIM_PENDING, 32'b100);
    expect_lim_group("after the short boundary", writes, 1);
    check("short length at the unit", 32'(win_cfg.short_len), 2);
    lim_refused(writes);
    wait_cycle(16385);
    expect_reg("long group applied", LIM_PENDING, 0);
    expect_lim_group("after the long boundary", writes, 2);
    check("long length at the unit", 32'(win_cfg.long_len), 8);

    $display("[%0d] nothing loads after the last boundary", cycle);
    lim_refused(writes);
    write_reg(LIM_COMMIT, 1, 1'b1);
    wait_cycle(32769);
    expect_reg("nothing pending", LIM_PENDING, 0);
    for (int group = 0; group < 3; group++) expect_lim_group("at the end", writes, group);
  endtask

  // Lock bit of a writable register, or -1 when no bit locks it
  function automatic int lock_bit(input addr_t addr);
    if (addr == LIM_COMMIT || (addr >= LIM_FAST_MW && addr <= AVG_LONG_SHIFT)) return LOCK_LIM;
    if ((addr >= CAP_KP && addr <= CAP_MAX_MW) || (addr >= CAP_GAIN && addr < EST_WEIGHT)) begin
      return LOCK_CAP;
    end
    if (addr == 12'h130 || addr == 12'h134 || (addr >= EST_WEIGHT && addr < ALLOC_WEIGHT)) begin
      return LOCK_EST;
    end
    if (addr == ALLOC_MANUAL || (addr >= ALLOC_WEIGHT && addr < DVFS_VF)) return LOCK_ALLOC;
    if (addr >= DVFS_VF && addr <= DVFS_REQ_GAP) return LOCK_DVFS;
    if (addr >= DRP_THRESH && addr < DRP_EVENT_LOG) return LOCK_DRP;
    if (addr >= WARN_CTRL && addr < WARN_TRIPPED) return LOCK_DRP;
    if (addr >= GB_CTRL && addr <= GB_STEP) return LOCK_DVFS;
    if (addr >= GB_EST_SCALE && addr < GB_EST_SCALE + 14'(4 * 48)) return LOCK_EST;
    if (addr >= ALLOC_VSQ_GB && addr < ALLOC_VSQ_GB + 14'(4 * 48)) return LOCK_ALLOC;
    if (addr >= CT_CUR_LIMIT && addr < WARN_CTRL) return LOCK_CT;
    return -1;
  endfunction

  // Lock one group on its own and write all of its registers
  task automatic lock_sweep(input int bit_index);
    logic [31:0] old_value[$];
    logic [31:0] data;
    int          count;
    do_reset();
    write_reg(LOCK, 32'(1) << bit_index);
    expect_reg($sformatf("LOCK bit %0d alone", bit_index), LOCK, 32'(1) << bit_index);

    // Write the inverted implemented bits, which keep a length nonzero
    count = 0;
    foreach (map[i]) begin
      old_value.push_back('0);
      if (lock_bit(map[i].addr) != bit_index) continue;
      read_reg(map[i].addr, old_value[i]);
      write_reg(map[i].addr, ~old_value[i] & map[i].bits, 1'b1);
      read_reg(map[i].addr, data);
      check($sformatf("0x%03h kept under lock bit %0d", map[i].addr, bit_index), data,
            old_value[i]);
      count++;
    end

    // Refuse the commit under LOCK.LIM
    if (bit_index == LOCK_LIM) begin
      write_reg(LIM_COMMIT, 1, 1'b1);
      expect_reg("nothing pending after a refused commit", LIM_PENDING, 0);
      count++;
    end

    // Commit other groups and check that their shadows were not written
    if (bit_index == LOCK_CAP || bit_index == LOCK_EST || bit_index == LOCK_ALLOC) begin
      write_reg(LIM_COMMIT, 1);
      wait_next_epoch();
      expect_reg("epoch group applied", LIM_PENDING, 32'b110);
      foreach (map[i]) begin
        if (lock_bit(map[i].addr) != bit_index) continue;
        read_reg(map[i].addr, data);
        check($sformatf("0x%03h after a commit under lock bit %0d", map[i].addr, bit_index),
              data, old_value[i]);
      end
    end
    $display("[%0d] lock bit %0d refused %0d registers", cycle, bit_index, count);
    if (count == 0) fail($sformatf("lock bit %0d has no register", bit_index));
  endtask

  // Drive one cycle of crossings at the log inputs, from a falling edge
  task automatic cross_cycle(input logic [NCLUSTER-1:0] clusters, input timebase_t stamp);
    drp_cross = clusters;
    evt_time  = stamp;
    for (int k = 0; k < NCLUSTER; k++) evt_code[k] = drp_code_t'(k + 8);
    @(negedge clk);
    drp_cross = '0;
  endtask

  task automatic expect_event(input string what, input int cluster, input timebase_t stamp);
    expect_reg({what, " event word"}, DRP_EVENT_LOG,
               32'h8000_0000 | (32'(cluster) << 16) | 32'(cluster + 8));
    expect_reg({what, " stamp low"}, DRP_EVENT_TS_LO, stamp[31:0]);
    expect_reg({what, " stamp high"}, DRP_EVENT_TS_HI, stamp[63:32]);
  endtask

  // Event log: pops, empty reads, order, drops and their interrupt
  task automatic test_evtlog();
    logic [31:0] data;
    $display("[%0d] empty log", cycle);
    expect_reg("empty read", DRP_EVENT_LOG, 0);
    expect_reg("empty count", DRP_EVENT_COUNT, 0);
    expect_reg("holding stamp after reset", DRP_EVENT_TS_LO, 0);

    $display("[%0d] two clusters in one cycle", cycle);
    cross_cycle(16'h0084, 64'h0000_0005_0000_04D2);
    expect_reg("count in the first cycle after the pulse", DRP_EVENT_COUNT, 0);
    expect_reg("count after the write", DRP_EVENT_COUNT, 2);
    expect_event("first", 2, 64'h0000_0005_0000_04D2);
    expect_reg("count after a pop", DRP_EVENT_COUNT, 1);
    expect_event("second", 7, 64'h0000_0005_0000_04D2);
    expect_reg("empty after two pops", DRP_EVENT_LOG, 0);
    expect_reg("empty read keeps the holding register", DRP_EVENT_TS_LO, 32'h0000_04D2);
    expect_reg("no drop", DRP_EVENT_DROPPED, 0);

    $display("[%0d] fill to 32 and drop", cycle);
    cross_cycle(16'hFFFF, 64'd100);
    cross_cycle(16'hFFFF, 64'd101);
    cross_cycle(16'h000F, 64'd102);
    @(negedge clk);
    @(negedge clk);
    expect_reg("full count", DRP_EVENT_COUNT, 32);
    expect_reg("four dropped", DRP_EVENT_DROPPED, 4);
    read_reg(IRQ_STATUS, data);
    check("overflow interrupt", data & (1 << IRQ_EVT_OVERFLOW), 1 << IRQ_EVT_OVERFLOW);
    expect_event("oldest of the full log", 0, 64'd100);
    cross_cycle(16'h0222, 64'd103);
    @(negedge clk);
    @(negedge clk);
    expect_reg("one written after a pop", DRP_EVENT_COUNT, 32);
    expect_reg("two more dropped", DRP_EVENT_DROPPED, 6);
    for (int n = 1; n < 16; n++) expect_event("first cycle in order", n, 64'd100);
    for (int n = 0; n < 16; n++) expect_event("second cycle in order", n, 64'd101);
    expect_event("lowest cluster of the last cycle", 1, 64'd103);
    expect_reg("drained", DRP_EVENT_LOG, 0);

    $display("[%0d] clear in a drop cycle", cycle);
    cross_cycle(16'hFFFF, 64'd200);
    cross_cycle(16'hFFFF, 64'd201);
    @(negedge clk);
    drive_setup(1'b1, DRP_EVENT_DROPPED, 32'h1234);
    drp_cross = 16'h00FF;
    drive_access();
    drp_cross = '0;
    drive_idle();
    expect_reg("drops of the clearing cycle", DRP_EVENT_DROPPED, 8);

    $display("[%0d] saturation", cycle);
    drp_cross = 16'hFFFF;
    repeat (4100) @(negedge clk);
    drp_cross = '0;
    @(negedge clk);
    expect_reg("saturated", DRP_EVENT_DROPPED, 32'hFFFF);
    write_reg(DRP_EVENT_DROPPED, 0);
    expect_reg("cleared", DRP_EVENT_DROPPED, 0);

    $display("[%0d] reset empties the log", cycle);
    cross_cycle(16'h0001, 64'd300);
    do_reset();
    expect_reg("count after reset", DRP_EVENT_COUNT, 0);
    expect_reg("stamp after reset", DRP_EVENT_TS_LO, 0);
    expect_reg("log after reset", DRP_EVENT_LOG, 0);
    expect_reg("overflow cleared", IRQ_STATUS, 0);
  endtask

  // Out-of-slot and missing-beat bitmaps, one bit per core
  task automatic test_telemetry();
    logic [31:0] data;
    $display("[%0d] bitmaps after reset", cycle);
    expect_reg("TLM_OOS_LO after reset", TLM_OOS_LO, 0);
    expect_reg("TLM_OOS_HI after reset", TLM_OOS_HI, 0);
    expect_reg("TLM_MISSING_LO after reset", TLM_MISSING_LO, 0);
    expect_reg("TLM_MISSING_HI after reset", TLM_MISSING_HI, 0);

    $display("[%0d] out-of-slot pulses of cores 0, 5, 31, 32 and 63", cycle);
    tlm_oos[0]  = 1'b1;
    tlm_oos[5]  = 1'b1;
    tlm_oos[31] = 1'b1;
    tlm_oos[32] = 1'b1;
    tlm_oos[63] = 1'b1;
    @(negedge clk);
    tlm_oos = '0;
    expect_reg("TLM_OOS_LO", TLM_OOS_LO, 32'h8000_0021);
    expect_reg("TLM_OOS_HI", TLM_OOS_HI, 32'h8000_0001);
    expect_reg("no missing bit from an out-of-slot pulse", TLM_MISSING_LO, 0);
    expect_reg("IRQ_STATUS after out-of-slot pulses", IRQ_STATUS, 1 << IRQ_TLM_OOS);

    $display("[%0d] missing pulses of cores 1 and 33", cycle);
    tlm_missing[1]  = 1'b1;
    tlm_missing[33] = 1'b1;
    @(negedge clk);
    tlm_missing = '0;
    expect_reg("TLM_MISSING_LO", TLM_MISSING_LO, 32'h0000_0002);
    expect_reg("TLM_MISSING_HI", TLM_MISSING_HI, 32'h0000_0002);
    expect_reg("TLM_OOS_LO kept", TLM_OOS_LO, 32'h8000_0021);
    expect_reg("IRQ_STATUS after missing pulses", IRQ_STATUS,
               (1 << IRQ_TLM_MISSING) | (1 << IRQ_TLM_OOS));

    $display("[%0d] write-one-to-clear with byte strobes", cycle);
    write_reg(TLM_OOS_LO, 32'h0000_0001, 1'b0, 4'b0001);
    expect_reg("core 0 cleared", TLM_OOS_LO, 32'h8000_0020);
    write_reg(TLM_OOS_LO, 32'h8000_0000, 1'b0, 4'b0111);
    expect_reg("strobed-off lane kept", TLM_OOS_LO, 32'h8000_0020);
    write_reg(TLM_OOS_LO, 32'h0000_0000);
    expect_reg("zero write kept", TLM_OOS_LO, 32'h8000_0020);
    write_reg(TLM_OOS_LO, 32'hFFFF_FFFF);
    expect_reg("low word cleared", TLM_OOS_LO, 0);
    expect_reg("high word untouched", TLM_OOS_HI, 32'h8000_0001);
    write_reg(TLM_OOS_HI, 32'h8000_0000);
    expect_reg("core 63 cleared", TLM_OOS_HI, 32'h0000_0001);
    write_reg(TLM_OOS_HI, 32'hFFFF_FFFF);
    expect_reg("high word cleared", TLM_OOS_HI, 0);
    write_reg(TLM_MISSING_LO, 32'h0000_0002);
    expect_reg("missing low cleared", TLM_MISSING_LO, 0);
    expect_reg("missing high kept", TLM_MISSING_HI, 32'h0000_0002);

    $display("[%0d] a pulse in the access phase of a clear wins", cycle);
    drive_setup(1'b1, TLM_OOS_LO, 32'hFFFF_FFFF);
    drive_access();
    tlm_oos[0]  = 1'b1;
    tlm_oos[17] = 1'b1;
    #1;
    if (!pready || pslverr) fail("clear of TLM_OOS_LO not served");
    drive_idle();
    tlm_oos = '0;
    expect_reg("set wins over the clear", TLM_OOS_LO, 32'h0002_0001);
    read_reg(IRQ_STATUS, data);
    check("TLM_OOS interrupt bit", data & (1 << IRQ_TLM_OOS), 1 << IRQ_TLM_OOS);

    $display("[%0d] every core in turn", cycle);
    write_reg(TLM_OOS_LO, 32'hFFFF_FFFF);
    for (int c = 0; c < NCORE; c++) begin
      tlm_oos[c] = 1'b1;
      @(negedge clk);
      tlm_oos = '0;
      if (c < 32) begin
        expect_reg($sformatf("TLM_OOS_LO core %0d", c), TLM_OOS_LO, 32'(1) << c);
        write_reg(TLM_OOS_LO, 32'(1) << c);
      end else begin
        expect_reg($sformatf("TLM_OOS_HI core %0d", c), TLM_OOS_HI, 32'(1) << (c - 32));
        write_reg(TLM_OOS_HI, 32'(1) << (c - 32));
      end
    end
    expect_reg("low word empty", TLM_OOS_LO, 0);
    expect_reg("high word empty", TLM_OOS_HI, 0);
  endtask

  // ALLOC_MANUAL bit 0 reaches the allocator settings after a commit
  task automatic test_manual();
    $display("[%0d] ALLOC_MANUAL bit 0", cycle);
    write_reg(ALLOC_MANUAL, 32'h1);
    expect_reg("active copy before the commit", ALLOC_MANUAL, 0);
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    expect_reg("manual after the commit", ALLOC_MANUAL, 1);
    check("manual at the allocator", 32'(alloc_cfg.manual), 1);
    write_reg(ALLOC_MANUAL, 32'h2);
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    expect_reg("bit 1 ignored", ALLOC_MANUAL, 0);
    check("manual cleared at the allocator", 32'(alloc_cfg.manual), 0);
  endtask

  // Allocator results
  localparam int ALLOC_REGION_WORDS = 64;

  // The full design grants at epoch cycle 325 (estimate at 292, one cycle in the averager and
  // 32 in the capping controller), so the allocator publishes at epoch cycle 645. A +GRANT_CYCLE
  // argument moves the grant as late as the schedule allows.
  localparam int ALLOC_GRANT_CYCLE = 325;
  localparam int ALLOC_GRANT_LAST = 362;
  localparam int ALLOC_LATENCY = 320;

  // Give the allocator tests one epoch for every result they publish
  localparam int ALLOC_MAX_CYCLES = MAX_CYCLES + (NA + 40) * EPOCH_CYCLES;

  typedef struct packed {
    pstate_t [NA-1:0] target;
    mw_t              floor_sum;
    logic             floor_limit;
  } alloc_result_t;

  alloc_result_t result_last;
  alloc_result_t result_queued;
  alloc_result_t result_running;
  alloc_result_t published;
  int            grant_cycle;
  int            publish_cycle;
  int            run_end;
  int            grant_epoch_cycle = ALLOC_GRANT_CYCLE;

  // Floors summed from the settings instead of the queued result, against a budget
  bit            floors_from_settings = 1'b0;
  int unsigned   floor_budget = 0;

  initial begin
    alloc_valid       = 1'b0;
    alloc_target      = '0;
    alloc_floor_sum   = '0;
    alloc_floor_limit = 1'b0;
    result_last       = '0;
    published         = '0;
    grant_cycle       = -1;
    publish_cycle     = -1;
    run_end           = -1;
  end

  // Sum the floors at the allocator port, every domain present
  function automatic alloc_result_t floors_of_settings(input pstate_t [NA-1:0] targets);
    alloc_result_t result;
    int unsigned   sum;
    sum = 0;
    for (int k = 0; k < NA; k++) sum += alloc_cfg.floor_mw[k];
    result.target      = targets;
    result.floor_sum   = sum > 32'hFFFFF ? '1 : mw_t'(sum);
    result.floor_limit = sum > floor_budget;
    return result;
  endfunction

  // First grant cycle still ahead
  function automatic int next_grant();
    int grant;
    grant = (cycle / EPOCH_CYCLES) * EPOCH_CYCLES + grant_epoch_cycle;
    if (grant <= cycle) grant += EPOCH_CYCLES;
    return grant;
  endfunction

  // Run the allocator once an epoch
  // A run takes the result queued for its grant, or else repeats the last result as a run on
  // unchanged inputs does, and publishes it in a one-cycle o_valid 320 cycles after the grant.
  // A reset abandons the run and the queued result and returns the outputs to 0.
  always @(negedge clk) begin
    alloc_valid = 1'b0;
    if (!rst_n) begin
      alloc_target      = '0;
      alloc_floor_sum   = '0;
      alloc_floor_limit = 1'b0;
      result_last       = '0;
      grant_cycle       = -1;
      publish_cycle     = -1;
      run_end           = -1;
    end else begin
      if (cycle == run_end) begin
        alloc_valid       = 1'b1;
        alloc_target      = result_running.target;
        alloc_floor_sum   = result_running.floor_sum;
        alloc_floor_limit = result_running.floor_limit;
        result_last       = result_running;
        run_end           = -1;
      end
      if (cycle % EPOCH_CYCLES == grant_epoch_cycle) begin
        result_running = (cycle == grant_cycle) ? result_queued : result_last;
        if (floors_from_settings) result_running = floors_of_settings(result_running.target);
        run_end        = cycle + ALLOC_LATENCY;
      end
    end
  end

  // Queue a result for the next grant still ahead
  // The grant is always a later cycle, so the run process never meets a half-written queue.
  task automatic publish_next(input alloc_result_t result);
    while (publish_cycle >= cycle) @(negedge clk);
    grant_cycle = next_grant();
    result_queued = result;
    publish_cycle = grant_cycle + ALLOC_LATENCY;
    published     = result;
  endtask

  // Publish and wait for the o_valid cycle
  task automatic publish(input alloc_result_t result);
    publish_next(result);
    wait_cycle(publish_cycle);
  endtask

  function automatic pstate_t [NA-1:0] random_targets();
    pstate_t [NA-1:0] targets;
    for (int k = 0; k < NA; k++) targets[k] = pstate_t'($urandom_range(15, 0));
    return targets;
  endfunction

  // Change every domain to a different random P-state
  function automatic pstate_t [NA-1:0] changed_targets(input pstate_t [NA-1:0] targets);
    for (int k = 0; k < NA; k++) targets[k] ^= pstate_t'($urandom_range(15, 1));
    return targets;
  endfunction

  // Add a random floor sum and flag to a set of targets
  function automatic alloc_result_t with_floors(input pstate_t [NA-1:0] targets);
    alloc_result_t result;
    result.target      = targets;
    result.floor_sum   = mw_t'($urandom);
    result.floor_limit = 1'($urandom);
    return result;
  endfunction

  // Read the floor sum and flag
  task automatic expect_floors(input string stimulus, input alloc_result_t result);
    expect_reg($sformatf("ALLOC_FLOOR_SUM_MW after %s, setup in cycle %0d", stimulus, cycle),
               ALLOC_FLOOR_SUM_MW, 32'(result.floor_sum));
    expect_reg($sformatf("ALLOC_STATUS after %s, setup in cycle %0d", stimulus, cycle),
               ALLOC_STATUS, 32'(result.floor_limit));
  endtask

  // Read every domain in ascending order, then the floor sum and flag
  task automatic expect_result(input string stimulus, input alloc_result_t result);
    for (int k = 0; k < NA; k++) begin
      expect_reg($sformatf("ALLOC_TARGET(%0d) after %s, setup in cycle %0d", k, stimulus, cycle),
                 ALLOC_TARGET + 12'(4 * k), 32'(result.target[k]));
    end
    expect_floors(stimulus, result);
  endtask

  // Read one domain with its setup phase a given number of cycles after the o_valid cycle
  task automatic expect_near_valid(input int domain, input int offset);
    pstate_t [NA-1:0] old_targets;
    pstate_t [NA-1:0] new_targets;
    int               valid_cycle;
    old_targets = published.target;
    new_targets  = changed_targets(old_targets);
    publish_next(with_floors(new_targets));
    valid_cycle = publish_cycle;
    wait_cycle(valid_cycle + offset);
    expect_reg($sformatf("ALLOC_TARGET(%0d) 0x%0h to 0x%0h, setup in cycle %0d, o_valid in %0d",
                         domain, old_targets[domain], new_targets[domain], cycle, valid_cycle),
               ALLOC_TARGET + 12'(4 * domain), 32'(offset < 0 ? old_targets[domain] : new_targets[domain]));
  endtask

  task automatic test_alloc_target();
    int unsigned      seed;
    logic      [31:0] data;
    pstate_t   [NA-1:0] targets;
    alloc_result_t    kept;
    alloc_cfg_t       alloc_before;
    int               domains[$];
    seed = seed_stimulus();

    // Check the reset values
    $display("[%0d] ALLOC_TARGET of %0d domains after reset, seed %0d", cycle, NA, seed);
    expect_result("reset", '0);
    expect_reg("RESULT_STATUS before any o_valid", RESULT_STATUS, 0);

    // Publish corner patterns
    $display("[%0d] corner patterns", cycle);
    publish(with_floors('1));
    expect_result("all P15", published);
    expect_reg("RESULT_STATUS after the first o_valid", RESULT_STATUS, 32'h8);
    for (int k = 0; k < NA; k++) targets[k] = pstate_t'(k % 16);
    publish(with_floors(targets));
    expect_result("domain mod 16", published);
    for (int k = 0; k < NA; k++) targets[k] = pstate_t'(15 - k / 16);
    publish(with_floors(targets));
    expect_result("15 minus domain / 16", published);
    for (int k = 0; k < NA; k++) targets[k] = k % 2 == 0 ? pstate_t'(4'h5) : pstate_t'(4'hA);
    publish(with_floors(targets));
    expect_result("alternating 5 and A", published);
    publish(with_floors('0));
    expect_result("all P0", published);

    // Walk one P15 domain over P0
    $display("[%0d] one domain at P15 in turn", cycle);
    for (int j = 0; j < NA; j++) begin
      targets = '0;
      targets[j] = 4'hF;
      publish(with_floors(targets));
      expect_result($sformatf("domain %0d alone at P15", j), published);
    end

    // Publish random targets and hold them past the next run, which repeats them
    $display("[%0d] random targets", cycle);
    for (int n = 0; n < 12; n++) begin
      publish(with_floors(random_targets()));
      expect_result($sformatf("random set %0d", n), published);
    end
    wait_cycle(cycle + 1100);
    expect_result("1100 cycles without a new result", published);

    // Read next to the o_valid cycle
    // A setup phase one cycle before o_valid must return the old target, although the
    // target changes during its access phase.
    $display("[%0d] reads next to the o_valid cycle", cycle);
    domains = '{0, NA - 1, NA / 2, int'($urandom_range(NA - 1, 0))};
    foreach (domains[n]) begin
      for (int offset = -1; offset <= 1; offset++) expect_near_valid(domains[n], offset);
    end

    // Check that writes are refused and change nothing
    $display("[%0d] writes to ALLOC_TARGET", cycle);
    alloc_before = alloc_cfg;
    kept = published;
    write_reg(ALLOC_TARGET, 32'hFFFF_FFFF, 1'b1);
    write_reg(ALLOC_TARGET + 12'(4 * (NA - 1)), 32'h0, 1'b1);
    write_reg(ALLOC_TARGET + 12'(4 * (NA / 2)), 32'h0000_0003, 1'b1, 4'b0001);
    write_reg(ALLOC_FLOOR_SUM_MW, 32'h000F_FFFF, 1'b1);
    write_reg(ALLOC_STATUS, 32'h1, 1'b1);
    expect_result("refused writes", kept);
    expect_reg("LIM_PENDING after refused writes", LIM_PENDING, 0);
    if (alloc_cfg !== alloc_before) fail("alloc_cfg changed by an ALLOC_TARGET write");

    // Check that the low address bits are ignored
    for (int low = 1; low < 4; low++) begin
      expect_reg($sformatf("ALLOC_TARGET(%0d) at byte offset %0d", NA - 1, low),
                 ALLOC_TARGET + 12'(4 * (NA - 1) + low), 32'(kept.target[NA-1]));
    end

    // Check the unmapped rest of the region
    if (NA < ALLOC_REGION_WORDS) begin
      $display("[%0d] %0d unmapped words above the last domain", cycle, ALLOC_REGION_WORDS - NA);
      for (int k = NA; k < ALLOC_REGION_WORDS; k++) begin
        read_reg(ALLOC_TARGET + 12'(4 * k), data, 1'b1);
        write_reg(ALLOC_TARGET + 12'(4 * k), 32'hF, 1'b1);
      end
      expect_result("unmapped accesses", kept);
    end

    // Read under LOCK.ALLOC
    $display("[%0d] reads with the allocator settings locked", cycle);
    write_reg(LOCK, 32'h20);
    expect_result("LOCK.ALLOC", kept);
    publish(with_floors(random_targets()));
    expect_result("o_valid under LOCK.ALLOC", published);
    write_reg(ALLOC_TARGET, 32'h1, 1'b1);

    // Reset with targets published
    $display("[%0d] reset with targets published", cycle);
    publish(with_floors('1));
    do_reset();
    published = '0;
    expect_result("reset with all P15 published", '0);
    expect_reg("RESULT_STATUS after the reset", RESULT_STATUS, 0);
    expect_reg("LOCK after the reset", LOCK, 0);
    publish(with_floors(random_targets()));
    expect_result("first o_valid after the reset", published);
    $display("[%0d] ALLOC_TARGET checked", cycle);
  endtask

  // Record the cycles in which o_irq rises and falls
  int   irq_rise_cycle = -1;
  int   irq_fall_cycle = -1;
  logic irq_seen = 1'b0;
  always @(negedge clk) begin
    if (irq === 1'b1 && irq_seen !== 1'b1) irq_rise_cycle = cycle;
    if (irq === 1'b0 && irq_seen === 1'b1) irq_fall_cycle = cycle;
    irq_seen = irq;
  end

  // Read the floor sum or the flag with its setup phase next to the o_valid cycle
  task automatic floor_near_valid(input bit flag, input int offset);
    alloc_result_t old_result;
    alloc_result_t new_result;
    int            valid_cycle;
    old_result = published;
    new_result = old_result;
    if (flag) new_result.floor_limit = !old_result.floor_limit;
    else new_result.floor_sum = old_result.floor_sum ^ mw_t'($urandom_range(32'hFFFFF, 1));
    publish_next(new_result);
    valid_cycle = publish_cycle;
    wait_cycle(valid_cycle + offset);
    if (flag) begin
      expect_reg($sformatf("ALLOC_STATUS %0b to %0b, setup in cycle %0d, o_valid in %0d",
                           old_result.floor_limit, new_result.floor_limit, cycle, valid_cycle),
                 ALLOC_STATUS, 32'(offset < 0 ? old_result.floor_limit : new_result.floor_limit));
    end else begin
      expect_reg($sformatf("ALLOC_FLOOR_SUM_MW 0x%0h to 0x%0h, setup in cycle %0d, o_valid in %0d",
                           old_result.floor_sum, new_result.floor_sum, cycle, valid_cycle),
                 ALLOC_FLOOR_SUM_MW, 32'(offset < 0 ? old_result.floor_sum : new_result.floor_sum));
    end
  endtask

  // Check the interrupt line against what the status and enable allow
  task automatic expect_irq(input string what, input logic expected);
    if (irq !== expected) fail($sformatf("o_irq %b %s, expected %b", irq, what, expected));
  endtask

  // Floor sum, floor-limit flag and the FLOOR_LIMIT interrupt
  task automatic test_alloc_floor();
    int unsigned   seed;
    alloc_result_t result;
    int            valid_cycle;
    int            write_cycle;
    mw_t           sums[$];
    seed = seed_stimulus();

    // Check the reset values
    $display("[%0d] floor sum and flag after reset, seed %0d", cycle, seed);
    expect_floors("reset", '0);
    expect_reg("IRQ_STATUS after reset", IRQ_STATUS, 0);

    // Publish corner and random floor sums with the flag low
    $display("[%0d] floor sums with the flag low", cycle);
    write_reg(IRQ_ENABLE, 1 << IRQ_FLOOR_LIMIT);
    sums = '{20'h00001, 20'h80000, 20'hFFFFF, 20'h00000, 20'h7FFFF};
    for (int n = 0; n < 4; n++) sums.push_back(mw_t'($urandom));
    foreach (sums[n]) begin
      result = '0;
      result.target = random_targets();
      result.floor_sum = sums[n];
      publish(result);
      expect_floors($sformatf("floor sum 0x%05h", sums[n]), published);
    end
    expect_reg("IRQ_STATUS with the flag low", IRQ_STATUS, 0);
    expect_irq("with the flag low", 1'b0);

    // Read next to the o_valid cycle
    // A read whose setup phase is the o_valid cycle returns the new value, and one whose setup
    // phase is the cycle before returns the old value.
    $display("[%0d] reads next to the o_valid cycle", cycle);
    for (int offset = -1; offset <= 1; offset++) floor_near_valid(1'b0, offset);
    for (int offset = -1; offset <= 1; offset++) floor_near_valid(1'b1, offset);
    write_reg(IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    result = published;
    result.floor_limit = 1'b0;
    publish(result);
    write_reg(IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_reg("IRQ_STATUS cleared", IRQ_STATUS, 0);

    // Set the interrupt with the o_valid pulse
    // The bit is set at the edge that ends the o_valid cycle, so a read with its setup phase in
    // that cycle still returns it clear, and o_irq rises in the next cycle.
    $display("[%0d] floor limit with the interrupt enabled", cycle);
    result = published;
    result.floor_sum = mw_t'($urandom);
    result.floor_limit = 1'b1;
    publish_next(result);
    valid_cycle = publish_cycle;
    wait_cycle(valid_cycle);
    expect_irq("in the o_valid cycle", 1'b0);
    expect_reg("IRQ_STATUS, setup in the o_valid cycle", IRQ_STATUS, 0);
    expect_reg("IRQ_STATUS after the o_valid cycle", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_floors("floor limit", published);
    if (irq_rise_cycle != valid_cycle + 1) begin
      fail($sformatf("o_irq rose in cycle %0d, o_valid in %0d", irq_rise_cycle, valid_cycle));
    end

    // Clear the bit while the flag is held, with no o_valid until the next run
    $display("[%0d] clear with the flag held", cycle);
    write_cycle = cycle;
    write_reg(IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_reg("IRQ_STATUS cleared with the flag held", IRQ_STATUS, 0);
    if (irq_fall_cycle != write_cycle + 2) begin
      fail($sformatf("o_irq fell in cycle %0d, clear with setup in %0d", irq_fall_cycle,
                     write_cycle));
    end
    wait_cycle(valid_cycle + EPOCH_CYCLES - 2);
    expect_reg("IRQ_STATUS just before the next o_valid", IRQ_STATUS, 0);
    expect_irq("with the flag held and the bit clear", 1'b0);
    expect_floors("the flag held", published);

    // The next run repeats the result and sets the bit again
    expect_reg("IRQ_STATUS after the repeated o_valid", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    if (irq_rise_cycle != valid_cycle + EPOCH_CYCLES + 1) begin
      fail($sformatf("o_irq rose in cycle %0d, repeated o_valid in %0d", irq_rise_cycle,
                     valid_cycle + EPOCH_CYCLES));
    end

    // Clear in the o_valid cycle, where the set wins
    $display("[%0d] clear in the o_valid cycle", cycle);
    wait_cycle(valid_cycle + 2 * EPOCH_CYCLES - 1);
    write_reg(IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_reg("IRQ_STATUS after a clear in the o_valid cycle", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_irq("after a clear in the o_valid cycle", 1'b1);

    // Publish the flag low, which leaves the sticky bit set
    $display("[%0d] flag low after a floor limit", cycle);
    result = published;
    result.floor_limit = 1'b0;
    publish(result);
    expect_floors("the flag low again", published);
    expect_reg("IRQ_STATUS after the flag went low", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    write_reg(IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_reg("IRQ_STATUS cleared with the flag low", IRQ_STATUS, 0);
    expect_irq("with the bit clear", 1'b0);

    // Set the bit with its enable off, then enable it
    $display("[%0d] floor limit with the interrupt disabled", cycle);
    write_reg(IRQ_ENABLE, 0);
    result.floor_limit = 1'b1;
    publish(result);
    expect_floors("floor limit with the enable off", published);
    expect_reg("IRQ_STATUS with the enable off", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_irq("with the enable off", 1'b0);
    write_cycle = cycle;
    write_reg(IRQ_ENABLE, 1 << IRQ_FLOOR_LIMIT);
    expect_irq("after the enabling write", 1'b1);
    expect_reg("IRQ_ENABLE", IRQ_ENABLE, 1 << IRQ_FLOOR_LIMIT);
    if (irq_rise_cycle != write_cycle + 2) begin
      fail($sformatf("o_irq rose in cycle %0d, enable with setup in %0d", irq_rise_cycle,
                     write_cycle));
    end

    // Reset with the flag published
    $display("[%0d] reset with the floor limit published", cycle);
    do_reset();
    published = '0;
    expect_floors("reset with the floor limit published", '0);
    expect_reg("IRQ_STATUS after the reset", IRQ_STATUS, 0);
    expect_reg("RESULT_STATUS after the reset", RESULT_STATUS, 0);
    expect_irq("after the reset", 1'b0);
    result.floor_sum = mw_t'($urandom);
    publish(result);
    expect_floors("first o_valid after the reset", published);
    expect_reg("IRQ_STATUS after the first o_valid", IRQ_STATUS, 1 << IRQ_FLOOR_LIMIT);
    expect_reg("RESULT_STATUS after the first o_valid", RESULT_STATUS, 32'h8);
    expect_irq("with the enable reset", 1'b0);
    $display("[%0d] floor sum and floor limit checked", cycle);
  endtask

  // Floor sums summed from the ALLOC_FLOOR_MW settings
  // Every round writes new floors, checks that the next run still sums the committed ones,
  // then commits and checks the floors at the allocator port and the sum of the run that
  // follows the boundary. Odd rounds commit in the last cycles of an epoch.
  task automatic test_alloc_floor_cfg();
    int unsigned seed;
    int unsigned floors  [NA];
    int unsigned sum;
    int unsigned last_sum;
    int          valid_cycle;
    seed = seed_stimulus();
    floors_from_settings = 1'b1;
    $display("[%0d] floor sums of %0d domains from the settings, grant at epoch cycle %0d, seed %0d",
             cycle, NA, grant_epoch_cycle, seed);
    last_sum = 0;
    for (int round = 0; round < 8; round++) begin
      // Draw all ones, one domain, all zero, then random floors
      sum = 0;
      for (int k = 0; k < NA; k++) begin
        case (round)
          0: floors[k] = 32'hFFFF;
          1: floors[k] = (k == NA - 1) ? 32'h8001 : 0;
          2: floors[k] = 0;
          default: floors[k] = $urandom_range(32'hFFFF, 0);
        endcase
        sum += floors[k];
      end
      floor_budget = (round % 2 == 0 && sum > 0) ? sum - 1 : sum;
      $display("[%0d] round %0d, floor sum 0x%0h, budget 0x%0h", cycle, round, sum, floor_budget);
      foreach (floors[k]) write_reg(ALLOC_FLOOR_MW + 12'(4 * k), floors[k]);

      // Run on the committed floors before the commit
      valid_cycle = next_grant() + ALLOC_LATENCY;
      wait_cycle(valid_cycle + 1);
      expect_reg($sformatf("ALLOC_FLOOR_SUM_MW of round %0d before the commit", round),
                 ALLOC_FLOOR_SUM_MW, last_sum > 32'hFFFFF ? 32'hFFFFF : last_sum);
      expect_reg($sformatf("ALLOC_STATUS of round %0d before the commit", round), ALLOC_STATUS,
                 32'(last_sum > floor_budget));

      // Commit and check the floors at the port
      if (round % 2 == 1) wait_cycle((cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES - 3);
      write_reg(LIM_COMMIT, 1);
      wait_next_epoch();
      foreach (floors[k]) begin
        check($sformatf("floor_mw[%0d] at the allocator in round %0d", k, round),
              32'(alloc_cfg.floor_mw[k]), floors[k]);
      end

      // Run on the new floors in the same epoch
      valid_cycle = next_grant() + ALLOC_LATENCY;
      wait_cycle(valid_cycle + 1);
      expect_reg($sformatf("ALLOC_FLOOR_SUM_MW of round %0d, sum 0x%0h", round, sum),
                 ALLOC_FLOOR_SUM_MW, sum > 32'hFFFFF ? 32'hFFFFF : sum);
      expect_reg($sformatf("ALLOC_STATUS of round %0d, budget 0x%0h", round, floor_budget),
                 ALLOC_STATUS, 32'(sum > floor_budget));
      last_sum = sum;
    end
    $display("[%0d] floor sums from the settings checked", cycle);
  endtask

  // Early droop warning page
  typedef enum int {
    WARN_UNLISTED,
    WARN_RW,
    WARN_RO,
    WARN_WC
  } warn_kind_e;

  // Access type of a word of the warning page, from its register table
  function automatic warn_kind_e warn_kind(input addr_t addr);
    addr_t word;
    word = addr & ~addr_t'(3);
    if (word >= WARN_CTRL && word <= WARN_WINDOW) return WARN_RW;
    if (word >= WARN_THRESH && word < WARN_THRESH + 14'h40) return WARN_RW;
    if (word == WARN_TRIPPED) return WARN_RO;
    if (word >= WARN_AVG && word < WARN_AVG + 14'h40) return WARN_RO;
    if (word >= WARN_COUNT && word < DRP_UNWARNED + 14'h40) return WARN_WC;
    return WARN_UNLISTED;
  endfunction

  // Counter address of a statistic (0 WARN_COUNT, 1 WARN_HIT, 2 DRP_UNWARNED) and cluster
  localparam int NSTAT = 3;

  function automatic string stat_name(input int stat);
    case (stat)
      0: return "WARN_COUNT";
      1: return "WARN_HIT";
      default: return "DRP_UNWARNED";
    endcase
  endfunction

  function automatic addr_t stat_addr(input int stat, input int cluster);
    case (stat)
      0: return WARN_COUNT + addr_t'(4 * cluster);
      1: return WARN_HIT + addr_t'(4 * cluster);
      default: return DRP_UNWARNED + addr_t'(4 * cluster);
    endcase
  endfunction

  // Drive the statistics pulses of one cycle, from a falling edge
  task automatic set_stat_pulses(input logic [NSTAT-1:0][NCLUSTER-1:0] pulses);
    warn_trip_evt     = pulses[0];
    warn_hit_evt      = pulses[1];
    warn_unwarned_evt = pulses[2];
  endtask

  task automatic stat_pulse_cycle(input logic [NSTAT-1:0][NCLUSTER-1:0] pulses);
    set_stat_pulses(pulses);
    @(negedge clk);
    set_stat_pulses('0);
  endtask

  // Read every counter against the expected counts
  task automatic expect_counters(input string what, input int expected[NSTAT][NCLUSTER]);
    for (int s = 0; s < NSTAT; s++) begin
      for (int k = 0; k < NCLUSTER; k++) begin
        expect_reg($sformatf("%s(%0d) %s", stat_name(s), k, what), stat_addr(s, k),
                   32'(expected[s][k]));
      end
    end
  endtask

  // Check the settings at the warning unit against the register values
  task automatic expect_warn_cfg(input string what, input logic [31:0] ctrl,
                                 input logic [31:0] scope, input logic [31:0] level,
                                 input logic [31:0] shift, input logic [31:0] hold,
                                 input logic [31:0] blank, input logic [31:0] window,
                                 input logic [31:0] thresh[NCLUSTER]);
    check({what, " enable"}, 32'(warn_cfg.enable), ctrl & 32'h1);
    check({what, " scope_group"}, 32'(warn_cfg.scope_group), scope & 32'h1);
    check({what, " level"}, 32'(warn_cfg.level), level & 32'h7);
    check({what, " fast_shift"}, 32'(warn_cfg.fast_shift), shift & 32'h3);
    check({what, " slow_shift"}, 32'(warn_cfg.slow_shift), (shift >> 4) & 32'h7);
    check({what, " hold"}, 32'(warn_cfg.hold), hold & 32'hFFF);
    check({what, " blank"}, 32'(warn_cfg.blank), blank & 32'hFFF);
    check({what, " window"}, 32'(warn_cfg.window), window & 32'hFFF);
    for (int k = 0; k < NCLUSTER; k++) begin
      check($sformatf("%s rise[%0d]", what, k), 32'(warn_cfg.rise[k]), thresh[k] & 32'h3F);
      check($sformatf("%s rearm[%0d]", what, k), 32'(warn_cfg.rearm[k]),
            (thresh[k] >> 8) & 32'h3F);
    end
  endtask

  // Reset values, implemented bits, byte strobes, timing and refusals of the settings
  task automatic test_warn_access();
    logic [31:0] thresh[NCLUSTER];
    logic [31:0] data;
    settings_t   settings_before;

    $display("[%0d] warning registers after reset", cycle);
    expect_reg("WARN_CTRL", WARN_CTRL, 0);
    expect_reg("WARN_SCOPE", WARN_SCOPE, 0);
    expect_reg("WARN_LEVEL", WARN_LEVEL, 2);
    expect_reg("WARN_SHIFT", WARN_SHIFT, 32'h52);
    expect_reg("WARN_HOLD", WARN_HOLD, 64);
    expect_reg("WARN_BLANK", WARN_BLANK, 256);
    expect_reg("WARN_WINDOW", WARN_WINDOW, 128);
    for (int k = 0; k < NCLUSTER; k++) begin
      thresh[k] = 32'h0408;
      expect_reg($sformatf("WARN_THRESH(%0d)", k), WARN_THRESH + addr_t'(4 * k), 32'h0408);
      expect_reg($sformatf("WARN_AVG(%0d)", k), WARN_AVG + addr_t'(4 * k), 0);
      for (int s = 0; s < NSTAT; s++) begin
        expect_reg($sformatf("%s(%0d)", stat_name(s), k), stat_addr(s, k), 0);
      end
    end
    expect_reg("WARN_TRIPPED", WARN_TRIPPED, 0);
    expect_warn_cfg("after reset", 0, 0, 2, 32'h52, 64, 256, 128, thresh);

    $display("[%0d] implemented bits", cycle);
    write_reg(WARN_CTRL, 32'hFFFF_FFFF);
    expect_reg("WARN_CTRL all ones", WARN_CTRL, 1);
    write_reg(WARN_SCOPE, 32'hFFFF_FFFF);
    expect_reg("WARN_SCOPE all ones", WARN_SCOPE, 1);
    write_reg(WARN_LEVEL, 32'hFFFF_FFFF);
    expect_reg("WARN_LEVEL all ones", WARN_LEVEL, 7);
    write_reg(WARN_SHIFT, 32'hFFFF_FFFF);
    expect_reg("WARN_SHIFT all ones", WARN_SHIFT, 32'h73);
    write_reg(WARN_HOLD, 32'hFFFF_FFFF);
    expect_reg("WARN_HOLD all ones", WARN_HOLD, 32'hFFF);
    write_reg(WARN_BLANK, 32'h0001_2345);
    expect_reg("WARN_BLANK", WARN_BLANK, 32'h345);
    write_reg(WARN_WINDOW, 0);
    expect_reg("WARN_WINDOW zero", WARN_WINDOW, 0);
    for (int k = 0; k < NCLUSTER; k++) begin
      data = 32'hC0C0_C0C0 | (32'(k + 17) << 8) | 32'(2 * k + 1);
      thresh[k] = data & 32'h3F3F;
      write_reg(WARN_THRESH + addr_t'(4 * k), data);
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg($sformatf("WARN_THRESH(%0d) written", k), WARN_THRESH + addr_t'(4 * k),
                 thresh[k]);
    end
    expect_warn_cfg("after writes", 1, 1, 7, 32'h73, 32'hFFF, 32'h345, 0, thresh);

    $display("[%0d] byte strobes", cycle);
    write_reg(WARN_SHIFT, 32'h0000_0001, 1'b0, 4'b0001);
    expect_reg("WARN_SHIFT lane 0", WARN_SHIFT, 32'h01);
    write_reg(WARN_SHIFT, 32'hFFFF_FF00, 1'b0, 4'b1110);
    expect_reg("WARN_SHIFT upper lanes", WARN_SHIFT, 32'h01);
    write_reg(WARN_HOLD, 32'h0000_0A5C, 1'b0, 4'b0010);
    expect_reg("WARN_HOLD lane 1", WARN_HOLD, 32'hAFF);
    write_reg(WARN_BLANK, 32'h0000_005C, 1'b0, 4'b0001);
    expect_reg("WARN_BLANK lane 0", WARN_BLANK, 32'h35C);
    write_reg(WARN_THRESH + 14'd12, 32'h0000_2A00, 1'b0, 4'b0010);
    thresh[3] = (thresh[3] & 32'h3F) | 32'h2A00;
    expect_reg("WARN_THRESH(3) lane 1", WARN_THRESH + 14'd12, thresh[3]);
    write_reg(WARN_THRESH + 14'd12, 32'h0000_0011, 1'b0, 4'b0001);
    thresh[3] = 32'h2A11;
    expect_reg("WARN_THRESH(3) lane 0", WARN_THRESH + 14'd12, thresh[3]);
    write_reg(WARN_CTRL, 32'h0000_0100, 1'b0, 4'b0011);
    expect_reg("WARN_CTRL cleared by lane 0", WARN_CTRL, 0);
    expect_warn_cfg("after strobes", 0, 1, 7, 32'h01, 32'hAFF, 32'h35C, 0, thresh);

    // A direct setting reaches the unit at the edge that ends the access phase
    $display("[%0d] setting in force from the cycle after the access phase", cycle);
    drive_setup(1'b1, WARN_LEVEL, 32'd3);
    #1;
    check("level in the setup phase", 32'(warn_cfg.level), 7);
    drive_access();
    #1;
    check("level in the access phase", 32'(warn_cfg.level), 7);
    drive_idle();
    #1;
    check("level after the access phase", 32'(warn_cfg.level), 3);

    $display("[%0d] refused writes", cycle);
    settings_before = settings;
    write_reg(WARN_TRIPPED, 32'hFFFF, 1'b1);
    write_reg(WARN_AVG, 32'hFFFF_FFFF, 1'b1);
    write_reg(WARN_AVG + 14'h3C, 32'h1, 1'b1, 4'b0001);
    write_reg(WARN_CTRL, 1, 1'b1, 4'hF, 3'b000);
    write_reg(WARN_LEVEL, 5, 1'b1, 4'hF, 3'b110);
    write_reg(WARN_THRESH, 32'h0101, 1'b1, 4'hF, 3'b010);
    if (settings !== settings_before) fail("a setting changed by a refused write");
    expect_reg("WARN_CTRL after refused writes", WARN_CTRL, 0);
    expect_reg("WARN_LEVEL after refused writes", WARN_LEVEL, 3);
    expect_reg("WARN_THRESH(0) after refused writes", WARN_THRESH, thresh[0]);

    $display("[%0d] reset restores the settings", cycle);
    do_reset();
    for (int k = 0; k < NCLUSTER; k++) thresh[k] = 32'h0408;
    expect_warn_cfg("after a second reset", 0, 0, 2, 32'h52, 64, 256, 128, thresh);
    expect_reg("WARN_HOLD after a second reset", WARN_HOLD, 64);
  endtask

  // LOCK.DRP refuses every warning setting, and nothing else locks them
  task automatic test_warn_lock();
    int count;
    $display("[%0d] other lock bits leave the warning settings writable", cycle);
    write_reg(LOCK, 32'h7E);
    write_reg(WARN_CTRL, 1);
    write_reg(WARN_THRESH + 14'h3C, 32'h0A0B);
    expect_reg("WARN_CTRL under the other locks", WARN_CTRL, 1);
    expect_reg("WARN_THRESH(15) under the other locks", WARN_THRESH + 14'h3C, 32'h0A0B);

    $display("[%0d] LOCK.DRP", cycle);
    write_reg(LOCK, 32'h01);
    expect_reg("LOCK all bits", LOCK, 32'h7F);
    count = 0;
    foreach (map[i]) begin
      logic [31:0] old_value;
      logic [31:0] data;
      if (warn_kind(map[i].addr) != WARN_RW) continue;
      read_reg(map[i].addr, old_value);
      write_reg(map[i].addr, ~old_value & map[i].bits, 1'b1);
      write_reg(map[i].addr, ~old_value & map[i].bits, 1'b1, 4'b0001);
      read_reg(map[i].addr, data);
      check($sformatf("0x%04h kept under LOCK.DRP", map[i].addr), data, old_value);
      count++;
    end
    if (count != 7 + NCLUSTER) fail($sformatf("%0d warning settings in the map", count));
    check("enable kept at the unit", 32'(warn_cfg.enable), 1);
    check("rearm[15] kept at the unit", 32'(warn_cfg.rearm[15]), 32'h0A);

    $display("[%0d] reads and counter clears stay served under the lock", cycle);
    warn_flag = 16'h0F0F;
    expect_reg("WARN_TRIPPED under the lock", WARN_TRIPPED, 32'h0F0F);
    stat_pulse_cycle({16'h0004, 16'h0002, 16'h0001});
    expect_reg("WARN_COUNT(0) before the clear", WARN_COUNT, 1);
    expect_reg("WARN_HIT(1) before the clear", WARN_HIT + 14'd4, 1);
    expect_reg("DRP_UNWARNED(2) before the clear", DRP_UNWARNED + 14'd8, 1);
    write_reg(WARN_COUNT, 0);
    write_reg(WARN_HIT + 14'd4, 0);
    write_reg(DRP_UNWARNED + 14'd8, 0);
    expect_reg("WARN_COUNT(0) cleared under the lock", WARN_COUNT, 0);
    expect_reg("WARN_HIT(1) cleared under the lock", WARN_HIT + 14'd4, 0);
    expect_reg("DRP_UNWARNED(2) cleared under the lock", DRP_UNWARNED + 14'd8, 0);
    write_reg(WARN_COUNT, 0, 1'b1, 4'hF, 3'b000);
    warn_flag = '0;
    $display("[%0d] %0d warning settings refused under LOCK.DRP", cycle, count);
  endtask

  // WARN_TRIPPED and WARN_AVG read the unit live, as it stands in the setup phase
  task automatic test_warn_status();
    logic [15:0] flags[$] = '{16'h0001, 16'h8000, 16'hA5A5, 16'hFFFF, 16'h0000};
    logic [31:0] expected;
    $display("[%0d] warning flags", cycle);
    foreach (flags[n]) begin
      warn_flag = flags[n];
      expect_reg($sformatf("WARN_TRIPPED 0x%04h", flags[n]), WARN_TRIPPED, 32'(flags[n]));
    end

    $display("[%0d] flags change in the access phase", cycle);
    warn_flag = 16'h1234;
    drive_setup(1'b0, WARN_TRIPPED, '0, 4'h0, 3'b000);
    drive_access();
    warn_flag = 16'h4321;
    #1;
    if (!pready || pslverr) fail("WARN_TRIPPED read not served");
    check("WARN_TRIPPED of the setup phase", prdata, 32'h1234);
    drive_idle();
    expect_reg("WARN_TRIPPED after the change", WARN_TRIPPED, 32'h4321);

    $display("[%0d] averages of every cluster", cycle);
    for (int k = 0; k < NCLUSTER; k++) begin
      warn_fast[k] = warn_avg_t'(14'h3FFF ^ (k * 14'h111));
      warn_slow[k] = warn_avg_t'(k * 14'h3D1 + 5);
    end
    warn_fast[2] = 14'd15360;
    warn_slow[2] = 14'd15360;
    warn_fast[3] = 14'h3FFF;
    warn_slow[3] = 14'h3FFF;
    for (int k = 0; k < NCLUSTER; k++) begin
      expected = (32'(warn_slow[k]) << 16) | 32'(warn_fast[k]);
      expect_reg($sformatf("WARN_AVG(%0d)", k), WARN_AVG + addr_t'(4 * k), expected);
    end
    for (int low = 1; low < 4; low++) begin
      expect_reg($sformatf("WARN_AVG(3) at byte offset %0d", low), WARN_AVG + addr_t'(12 + low),
                 32'h3FFF_3FFF);
    end

    $display("[%0d] averages change in the access phase", cycle);
    warn_fast[7] = 14'd256;
    warn_slow[7] = 14'd512;
    drive_setup(1'b0, WARN_AVG + 14'd28, '0, 4'h0, 3'b000);
    drive_access();
    warn_fast[7] = 14'd1000;
    warn_slow[7] = 14'd2000;
    #1;
    check("WARN_AVG(7) of the setup phase", prdata, (32'd512 << 16) | 32'd256);
    drive_idle();
    expect_reg("WARN_AVG(7) after the change", WARN_AVG + 14'd28, (32'd2000 << 16) | 32'd1000);
  endtask

  // Statistics counters: counting, read timing, saturation, clears and the WARN_TRIP interrupt
  task automatic test_warn_counters();
    int unsigned                         seed;
    int                                  counts    [NSTAT][NCLUSTER];
    logic        [NSTAT-1:0][NCLUSTER-1:0] pulses;
    logic        [31:0]                  data;
    int                                  pulse_cycle;
    seed = seed_stimulus();

    $display("[%0d] random pulses for 300 cycles, seed %0d", cycle, seed);
    foreach (counts[s, k]) counts[s][k] = 0;
    for (int n = 0; n < 300; n++) begin
      for (int s = 0; s < NSTAT; s++) pulses[s] = NCLUSTER'($urandom & $urandom);
      foreach (counts[s, k]) counts[s][k] += int'(pulses[s][k]);
      stat_pulse_cycle(pulses);
    end
    expect_counters("after random pulses", counts);

    $display("[%0d] read in the pulse cycle and after", cycle);
    warn_hit_evt[5] = 1'b1;
    fork
      begin
        @(negedge clk);
        warn_hit_evt = '0;
      end
    join_none
    expect_reg("WARN_HIT(5), setup in the pulse cycle", WARN_HIT + 14'd20, 32'(counts[1][5]));
    counts[1][5]++;
    expect_reg("WARN_HIT(5), setup after the pulse", WARN_HIT + 14'd20, 32'(counts[1][5]));

    $display("[%0d] clear with any data and strobes", cycle);
    write_reg(WARN_COUNT + 14'd4, 32'h0, 1'b0, 4'h0);
    counts[0][1] = 0;
    write_reg(WARN_HIT + 14'd60, 32'hFFFF_FFFF, 1'b0, 4'hF);
    counts[1][15] = 0;
    write_reg(DRP_UNWARNED, 32'h0000_0001, 1'b0, 4'b1000);
    counts[2][0] = 0;
    write_reg(DRP_UNWARNED + 14'd4, 32'h1234_5678, 1'b1, 4'hF, 3'b000);
    expect_counters("after clears", counts);

    $display("[%0d] clear and pulse of the same counter", cycle);
    for (int s = 0; s < NSTAT; s++) begin
      // Pulse in the access phase, counted after the clear
      drive_setup(1'b1, stat_addr(s, 6), 32'h0);
      drive_access();
      pulses = '0;
      pulses[s][6] = 1'b1;
      pulses[s][9] = 1'b1;
      set_stat_pulses(pulses);
      drive_idle();
      set_stat_pulses('0);
      counts[s][6] = 1;
      counts[s][9]++;
      expect_reg($sformatf("%s(6) after a clear with a pulse", stat_name(s)), stat_addr(s, 6), 1);

      // Pulse in the setup phase, counted before the clear
      pulses = '0;
      pulses[s][6] = 1'b1;
      set_stat_pulses(pulses);
      drive_setup(1'b1, stat_addr(s, 6), 32'h0);
      drive_access();
      set_stat_pulses('0);
      drive_idle();
      counts[s][6] = 0;
      expect_reg($sformatf("%s(6) after a pulse in the setup phase", stat_name(s)),
                 stat_addr(s, 6), 0);

      // Pulse in the cycle after the access phase
      drive_setup(1'b1, stat_addr(s, 6), 32'hFFFF_FFFF);
      drive_access();
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      set_stat_pulses(pulses);
      @(negedge clk);
      set_stat_pulses('0);
      counts[s][6] = 1;
    end
    expect_counters("after clears with pulses", counts);

    $display("[%0d] saturation of every counter", cycle);
    set_stat_pulses('1);
    repeat (65540) @(negedge clk);
    set_stat_pulses('0);
    foreach (counts[s, k]) counts[s][k] = 32'hFFFF;
    expect_counters("saturated", counts);
    stat_pulse_cycle('1);
    expect_counters("one pulse past saturation", counts);
    drive_setup(1'b1, WARN_HIT + 14'd8, 32'h0);
    drive_access();
    warn_hit_evt[2] = 1'b1;
    drive_idle();
    warn_hit_evt = '0;
    counts[1][2] = 1;
    write_reg(WARN_COUNT + 14'd8, 32'h0);
    counts[0][2] = 0;
    expect_counters("cleared after saturation", counts);

    $display("[%0d] WARN_TRIP interrupt", cycle);
    expect_reg("IRQ_STATUS after the trip pulses", IRQ_STATUS, 1 << IRQ_WARN_TRIP);
    write_reg(IRQ_STATUS, 1 << IRQ_WARN_TRIP);
    expect_reg("IRQ_STATUS cleared before the enable", IRQ_STATUS, 0);
    write_reg(IRQ_ENABLE, 1 << IRQ_WARN_TRIP);
    expect_reg("IRQ_ENABLE bit 11", IRQ_ENABLE, 1 << IRQ_WARN_TRIP);
    stat_pulse_cycle({16'hFFFF, 16'hFFFF, 16'h0000});
    expect_reg("IRQ_STATUS after hit and unwarned pulses", IRQ_STATUS, 0);
    expect_irq("after hit and unwarned pulses", 1'b0);
    pulse_cycle = cycle;
    warn_trip_evt[9] = 1'b1;
    fork
      begin
        @(negedge clk);
        warn_trip_evt = '0;
      end
    join_none
    expect_reg("IRQ_STATUS, setup in the trip pulse cycle", IRQ_STATUS, 0);
    expect_reg("IRQ_STATUS after the trip pulse", IRQ_STATUS, 1 << IRQ_WARN_TRIP);
    if (irq_rise_cycle != pulse_cycle + 1) begin
      fail($sformatf("o_irq rose in cycle %0d, trip pulse in %0d", irq_rise_cycle, pulse_cycle));
    end
    drive_setup(1'b1, IRQ_STATUS, 1 << IRQ_WARN_TRIP);
    drive_access();
    warn_trip_evt[0] = 1'b1;
    drive_idle();
    warn_trip_evt = '0;
    expect_reg("WARN_TRIP set wins over its clear", IRQ_STATUS, 1 << IRQ_WARN_TRIP);
    write_reg(IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg("IRQ_STATUS cleared", IRQ_STATUS, 0);
    @(negedge clk);
    expect_irq("after the clear", 1'b0);
    write_reg(WARN_COUNT, 0);
    expect_reg("IRQ_STATUS kept by a counter clear", IRQ_STATUS, 0);

    $display("[%0d] reset clears the counters", cycle);
    stat_pulse_cycle('1);
    do_reset();
    foreach (counts[s, k]) counts[s][k] = 0;
    expect_counters("after reset", counts);
    read_reg(IRQ_STATUS, data);
    check("IRQ_STATUS after reset", data, 0);
  endtask

  // Count the clear strobes that leave the block
  int clear_strobes = 0;
  always @(negedge clk) begin
    if (rst_n && (evt_drop_clear || |vreg_err_clr || |pll_err_clr)) clear_strobes++;
  end

  // Read every main-map register of the map, a sample of the status words and the lock
  task automatic expect_main_untouched(input string what);
    foreach (map[i]) begin
      if (map[i].addr >= WARN_CTRL) continue;
      expect_reg($sformatf("0x%03h %s", map[i].addr, what), map[i].addr, map[i].reset);
    end
    expect_reg({"LOCK ", what}, LOCK, 0);
    expect_reg({"LIM_PENDING ", what}, LIM_PENDING, 0);
    expect_reg({"IRQ_STATUS ", what}, IRQ_STATUS, 1 << IRQ_DRP_CROSS);
    expect_reg({"TLM_MISSING_LO ", what}, TLM_MISSING_LO, 32'hFFFF_FFFF);
    expect_reg({"TLM_OOS_HI ", what}, TLM_OOS_HI, 32'hFFFF_FFFF);
    expect_reg({"DRP_EVENT_DROPPED ", what}, DRP_EVENT_DROPPED, 4);
    expect_reg({"DRP_EVENT_COUNT ", what}, DRP_EVENT_COUNT, 32);
    if (clear_strobes != 0) fail($sformatf("%0d clear strobes %s", clear_strobes, what));
  endtask

  // Refused words of the page and above it, and no main-map effect from any other page
  task automatic test_warn_pages();
    logic [31:0] data;
    int          refused;
    int          served;
    $display("[%0d] fill the log, set the sticky bits and the integrator", cycle);
    cross_cycle(16'hFFFF, 64'd100);
    cross_cycle(16'hFFFF, 64'd101);
    cross_cycle(16'h000F, 64'd102);
    tlm_missing = '1;
    tlm_oos = '1;
    @(negedge clk);
    tlm_missing = '0;
    tlm_oos = '0;
    cap_integ = -34'sd5;
    repeat (4) @(negedge clk);
    write_reg(IRQ_STATUS, 32'hFFFF_FFFF & ~(32'(1) << IRQ_DRP_CROSS));
    clear_strobes = 0;
    expect_main_untouched("before the sweep");
    expect_reg("CAP_INTEG_HI before the sweep", CAP_INTEG_HI, 0);

    $display("[%0d] read every word from 0x1000 to 0x3FFC", cycle);
    refused = 0;
    served  = 0;
    for (int a = 'h1000; a < 'h4000; a += 4) begin
      logic expect_error;
      expect_error = a >= 'h1400 ? gb_kind(addr_t'(a)) == GB_UNLISTED :
          warn_kind(addr_t'(a)) == WARN_UNLISTED;
      read_reg(addr_t'(a), data, expect_error);
      if (expect_error) refused++;
      else served++;
    end
    $display("[%0d] %0d reads refused, %0d served", cycle, refused, served);
    if (served != 7 + 16 + 1 + 16 + 48 + GB_READABLE) begin
      fail($sformatf("%0d reads served", served));
    end
    expect_reg("CAP_INTEG_HI after the sweep", CAP_INTEG_HI, 0);
    expect_main_untouched("after the read sweep");

    $display("[%0d] write every word from 0x1000 to 0x3FFC", cycle);
    refused = 0;
    served  = 0;
    for (int a = 'h1000; a < 'h4000; a += 4) begin
      logic expect_error;
      expect_error = a >= 'h1400 ? gb_kind(addr_t'(a)) inside {GB_UNLISTED, GB_RO} :
          warn_kind(addr_t'(a)) inside {WARN_UNLISTED, WARN_RO};
      write_reg(addr_t'(a), 32'hFFFF_FFFF, expect_error);
      if (expect_error) refused++;
      else served++;
    end
    $display("[%0d] %0d writes refused, %0d served", cycle, refused, served);
    if (served != 7 + 16 + 48 + GB_WRITABLE) fail($sformatf("%0d writes served", served));
    expect_reg("WARN_SHIFT written", WARN_SHIFT, 32'h73);
    expect_reg("WARN_THRESH(0) written", WARN_THRESH, 32'h3F3F);
    expect_main_untouched("after the write sweep");

    $display("[%0d] shadows after a commit", cycle);
    write_reg(LIM_COMMIT, 1);
    wait_cycle((cycle / 16384 + 1) * 16384 + 1);
    foreach (map[i]) begin
      if (map[i].addr >= WARN_CTRL) continue;
      expect_reg($sformatf("0x%03h after the commit", map[i].addr), map[i].addr, map[i].reset);
    end
    expect_reg("nothing pending", LIM_PENDING, 0);
    for (int i = 0; i < GB_NENTRY; i++) begin
      expect_reg($sformatf("GB_EST_SCALE(%0d) after the commit", i), GB_EST_SCALE + addr_t'(4 * i),
                 32'hFFF);
      expect_reg($sformatf("ALLOC_VSQ_GB(%0d) after the commit", i), ALLOC_VSQ_GB + addr_t'(4 * i),
                 32'hFFFF);
    end
    expect_reg("GB_STEP written", GB_STEP, 32'h1F);

    $display("[%0d] byte offsets and the last words", cycle);
    read_reg(14'h1801, data, 1'b1);
    read_reg(14'h17FF, data, 1'b1);
    read_reg(14'h13FF, data, 1'b1);
    expect_reg("GB_CTRL at byte offset 1", GB_CTRL + 14'd1, 1);
    read_reg(14'h2000, data, 1'b1);
    read_reg(14'h3FFC, data, 1'b1);
    write_reg(14'h3FFC, 32'hFFFF_FFFF, 1'b1);
    expect_reg("WARN_CTRL at byte offset 3", WARN_CTRL + 14'd3, 1);

    $display("[%0d] held table read on the warning page", cycle);
    write_reg(ALLOC_MANUAL, 1);
    read_reg(ID, data);
    expect_held("after an ID read", 0, 0);
    expect_reg("WARN_COUNT(14) over ALLOC_MANUAL", WARN_COUNT + 14'd56, 0);
    expect_held("after WARN_COUNT(14)", 0, 0);
    write_reg(EST_WEIGHT, 32'h0ABC);
    read_reg(ID, data);
    read_reg(14'h1200, data, 1'b1);
    expect_held("after a refused read over EST_WEIGHT(0)", 0, 0);
    read_reg(ALLOC_WEIGHT, data);
    check("ALLOC_WEIGHT(0)", data, 128);
    expect_reg("WARN_LEVEL after a table read", WARN_LEVEL, 7);
    read_reg(ALLOC_WEIGHT, data);
    write_reg(WARN_HOLD, 32'h0000_0500, 1'b0, 4'b0010);
    expect_reg("WARN_HOLD merged after a table read", WARN_HOLD, 32'h5FF);
    write_reg(WARN_BLANK, 32'h40);
    read_reg(ALLOC_WEIGHT, data);
    write_reg(WARN_BLANK, 32'h0000_0300, 1'b0, 4'b0010);
    expect_reg("WARN_BLANK merged after a table read", WARN_BLANK, 32'h340);
  endtask

  // Voltage guardband page
  typedef enum int {
    GB_UNLISTED,
    GB_RW,
    GB_RO,
    GB_WC,
    GB_TABLE
  } gb_kind_e;

  localparam int GB_VWORDS = (NV + 15) / 16;
  localparam int GB_NSETTING = 9;
  localparam int GB_NENTRY = 48;
  localparam int GB_READABLE = GB_NSETTING + 3 + GB_VWORDS + 4 * NCLUSTER + 2 * GB_NENTRY;
  localparam int GB_WRITABLE = GB_NSETTING + 2 * NCLUSTER + 2 * GB_NENTRY;

  // Implemented bits and reset values of the settings, GB_CTRL to GB_STEP
  localparam logic [31:0] GB_BITS[GB_NSETTING] = '{
      32'h1, 32'hFF, 32'hFF, 32'hFF, 32'hF, 32'h7, 32'h3, 32'h3, 32'h1F
  };
  localparam logic [31:0] GB_RESET[GB_NSETTING] = '{0, 16, 4, 0, 4, 0, 0, 0, 0};

  // Access type of a word of the guardband page, from its register table
  function automatic gb_kind_e gb_kind(input addr_t addr);
    addr_t word;
    word = addr & ~addr_t'(3);
    if (word >= GB_CTRL && word <= GB_STEP) return GB_RW;
    if (word >= GB_PERIOD_LEFT && word <= GB_LEVELS) return GB_RO;
    if (word >= GB_VLEVELS && word < GB_VLEVELS + addr_t'(4 * GB_VWORDS)) return GB_RO;
    if (word >= GB_COUNT && word < GB_RAISES) return GB_RO;
    if (word >= GB_RAISES && word < GB_LOWERS + 14'h40) return GB_WC;
    if (word >= GB_EST_SCALE && word < GB_EST_SCALE + addr_t'(4 * GB_NENTRY)) return GB_TABLE;
    if (word >= ALLOC_VSQ_GB && word < ALLOC_VSQ_GB + addr_t'(4 * GB_NENTRY)) return GB_TABLE;
    return GB_UNLISTED;
  endfunction

  function automatic addr_t gb_setting_addr(input int i);
    return GB_CTRL + addr_t'(4 * i);
  endfunction

  // Expected read of a status word, packed from the unit's outputs as the bench drives them
  function automatic logic [31:0] gb_view(input addr_t word);
    logic [31:0] value;
    value = '0;
    if (word == GB_PERIOD_LEFT) value = 32'(gb_period_left);
    if (word == GB_SEVERE_FLAGS) value = 32'(gb_severe);
    if (word == GB_LEVELS) begin
      for (int k = 0; k < NCLUSTER; k++) value[2*k+:2] = gb_level[k];
    end
    for (int w = 0; w < GB_VWORDS; w++) begin
      if (word == GB_VLEVELS + addr_t'(4 * w)) begin
        for (int d = 16 * w; d < NV && d < 16 * (w + 1); d++) value[2*(d-16*w)+:2] = gb_vlevel[d];
      end
    end
    for (int k = 0; k < NCLUSTER; k++) begin
      if (word == GB_COUNT + addr_t'(4 * k)) value = 32'(gb_count[k]);
      if (word == GB_CALM_COUNT + addr_t'(4 * k)) value = 32'(gb_calm[k]);
    end
    return value;
  endfunction

  // Every status word of the page
  function automatic void gb_view_words(ref addr_t words[$]);
    words = '{GB_PERIOD_LEFT, GB_SEVERE_FLAGS, GB_LEVELS};
    for (int w = 0; w < GB_VWORDS; w++) words.push_back(GB_VLEVELS + addr_t'(4 * w));
    for (int k = 0; k < NCLUSTER; k++) begin
      words.push_back(GB_COUNT + addr_t'(4 * k));
      words.push_back(GB_CALM_COUNT + addr_t'(4 * k));
    end
  endfunction

  // Drive random unit outputs
  task automatic gb_random_status();
    for (int k = 0; k < NCLUSTER; k++) begin
      gb_level[k] = gb_level_t'($urandom);
      gb_count[k] = gb_count_t'($urandom);
      gb_calm[k]  = gb_calm_t'($urandom);
    end
    for (int d = 0; d < NV; d++) gb_vlevel[d] = gb_level_t'($urandom);
    gb_severe      = NCLUSTER'($urandom);
    gb_period_left = 9'($urandom);
  endtask

  // Check the settings at the port against the register values
  task automatic expect_gb_cfg(input string what, input logic [31:0] values[GB_NSETTING]);
    check({what, " enable"}, 32'(gb_cfg.enable), values[0]);
    check({what, " period"}, 32'(gb_cfg.period), values[1]);
    check({what, " high"}, 32'(gb_cfg.high), values[2]);
    check({what, " low"}, 32'(gb_cfg.low), values[3]);
    check({what, " calm"}, 32'(gb_cfg.calm), values[4]);
    check({what, " severe"}, 32'(gb_cfg.severe), values[5]);
    check({what, " min_level"}, 32'(gb_cfg.min_level), values[6]);
    check({what, " max_level"}, 32'(gb_cfg.max_level), values[7]);
    check({what, " step"}, 32'(gb_step), values[8]);
  endtask

  task automatic expect_gb_settings(input string what, input logic [31:0] values[GB_NSETTING]);
    for (int i = 0; i < GB_NSETTING; i++) begin
      expect_reg($sformatf("0x%04h %s", gb_setting_addr(i), what), gb_setting_addr(i), values[i]);
    end
    expect_gb_cfg(what, values);
  endtask

  // Table parts: entry 16 (L - 1) + p is level L, row p
  logic [31:0] scale_shadow[GB_NENTRY];
  logic [31:0] scale_active[GB_NENTRY];
  logic [31:0] vsq_shadow  [GB_NENTRY];
  logic [31:0] vsq_active  [GB_NENTRY];

  function automatic void gb_tables_reset();
    for (int i = 0; i < GB_NENTRY; i++) begin
      scale_shadow[i] = 32'h400;
      scale_active[i] = 32'h400;
      vsq_shadow[i]   = 0;
      vsq_active[i]   = 0;
    end
  endfunction

  function automatic void gb_tables_commit();
    scale_active = scale_shadow;
    vsq_active   = vsq_shadow;
  endfunction

  // Check both active copies at the ports and, when asked, through reads
  task automatic expect_gb_tables(input string what, input bit read = 1'b1);
    for (int level = 1; level < lat_pkg::GB_LEVELS; level++) begin
      for (int p = 0; p < NPSTATE; p++) begin
        check($sformatf("gb_scale[%0d][%0d] %s", level, p, what), 32'(gb_scale[level][p]),
              scale_active[16*(level-1)+p]);
        check($sformatf("gb_vsq[%0d][%0d] %s", level, p, what), 32'(gb_vsq[level][p]),
              vsq_active[16*(level-1)+p]);
      end
    end
    if (read) begin
      for (int i = 0; i < GB_NENTRY; i++) begin
        expect_reg($sformatf("GB_EST_SCALE(%0d) %s", i, what), GB_EST_SCALE + addr_t'(4 * i),
                   scale_active[i]);
        expect_reg($sformatf("ALLOC_VSQ_GB(%0d) %s", i, what), ALLOC_VSQ_GB + addr_t'(4 * i),
                   vsq_active[i]);
      end
    end
  endtask

  // Reset values, implemented bits, strobes, status views and refusals of the page
  task automatic test_gb_access();
    logic [31:0] values[GB_NSETTING];
    logic [31:0] data;
    addr_t       words [$];
    settings_t   settings_before;
    int          refused;

    $display("[%0d] guardband registers after reset", cycle);
    values = GB_RESET;
    expect_gb_settings("after reset", values);
    gb_view_words(words);
    foreach (words[n]) expect_reg($sformatf("0x%04h after reset", words[n]), words[n], 0);
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg($sformatf("GB_RAISES(%0d) after reset", k), GB_RAISES + addr_t'(4 * k), 0);
      expect_reg($sformatf("GB_LOWERS(%0d) after reset", k), GB_LOWERS + addr_t'(4 * k), 0);
    end
    gb_tables_reset();
    expect_gb_tables("after reset");

    $display("[%0d] implemented bits", cycle);
    for (int i = 0; i < GB_NSETTING; i++) begin
      write_reg(gb_setting_addr(i), 32'hFFFF_FFFF);
      values[i] = GB_BITS[i];
    end
    expect_gb_settings("all ones", values);
    for (int i = 0; i < GB_NSETTING; i++) begin
      data = 32'h5A5A_5A00 | 32'(3 * i + 1);
      write_reg(gb_setting_addr(i), data);
      values[i] = data & GB_BITS[i];
    end
    expect_gb_settings("small values", values);

    $display("[%0d] byte strobes", cycle);
    write_reg(GB_PERIOD, 32'h0000_00C3, 1'b0, 4'b0001);
    values[1] = 32'hC3;
    write_reg(GB_HIGH, 32'hFFFF_FF00, 1'b0, 4'b1110);
    write_reg(GB_STEP, 32'h0000_0011, 1'b0, 4'b0010);
    write_reg(GB_STEP, 32'hFFFF_FF16, 1'b0, 4'b0001);
    values[8] = 32'h16;
    write_reg(GB_CTRL, 32'h0000_0100, 1'b0, 4'b0011);
    values[0] = 0;
    expect_gb_settings("after strobes", values);

    // A setting reaches its port at the edge that ends the access phase
    $display("[%0d] setting at the port from the cycle after the access phase", cycle);
    drive_setup(1'b1, GB_MAX, 32'd2);
    #1;
    check("max_level in the setup phase", 32'(gb_cfg.max_level), values[7]);
    drive_access();
    #1;
    check("max_level in the access phase", 32'(gb_cfg.max_level), values[7]);
    drive_idle();
    #1;
    check("max_level after the access phase", 32'(gb_cfg.max_level), 2);
    values[7] = 2;

    $display("[%0d] status views", cycle);
    for (int round = 0; round < 4; round++) begin
      gb_random_status();
      if (round == 3) begin
        gb_level = '1;
        gb_vlevel = '1;
        gb_count = '1;
        gb_calm = '1;
        gb_severe = '1;
        gb_period_left = 9'd256;
      end
      foreach (words[n]) begin
        expect_reg($sformatf("0x%04h in round %0d", words[n], round), words[n], gb_view(words[n]));
      end
    end
    gb_level[9] = 2'd1;
    drive_setup(1'b0, GB_LEVELS, '0, 4'h0, 3'b000);
    drive_access();
    gb_level[9] = 2'd2;
    #1;
    if (!pready || pslverr) fail("GB_LEVELS read not served");
    gb_level[9] = 2'd1;
    check("GB_LEVELS of the setup phase", prdata, gb_view(GB_LEVELS));
    gb_level[9] = 2'd2;
    drive_idle();
    expect_reg("GB_LEVELS after the change", GB_LEVELS, gb_view(GB_LEVELS));

    $display("[%0d] refused writes", cycle);
    settings_before = settings;
    foreach (words[n]) write_reg(words[n], 32'hFFFF_FFFF, 1'b1);
    write_reg(GB_CTRL, 1, 1'b1, 4'hF, 3'b000);
    write_reg(GB_STEP, 3, 1'b1, 4'hF, 3'b110);
    write_reg(GB_EST_SCALE, 32'h123, 1'b1, 4'hF, 3'b010);
    write_reg(GB_RAISES, 0, 1'b1, 4'hF, 3'b000);
    if (settings !== settings_before) fail("a setting changed by a refused write");
    expect_gb_settings("after refused writes", values);

    $display("[%0d] unlisted words of the page", cycle);
    refused = 0;
    for (int a = 'h1400; a < 'h1800; a += 4) begin
      if (gb_kind(addr_t'(a)) != GB_UNLISTED) continue;
      read_reg(addr_t'(a), data, 1'b1);
      write_reg(addr_t'(a), 32'hFFFF_FFFF, 1'b1);
      refused++;
    end
    $display("[%0d] %0d unlisted words refused", cycle, refused);
    if (refused != 256 - GB_READABLE) fail($sformatf("%0d unlisted words", refused));
    if (NV < 64) begin
      for (int w = GB_VWORDS; w < 4; w++) begin
        read_reg(GB_VLEVELS + addr_t'(4 * w), data, 1'b1);
      end
    end
    if (settings !== settings_before) fail("a setting changed by an unlisted access");

    $display("[%0d] reset restores the settings", cycle);
    do_reset();
    expect_gb_settings("after a second reset", GB_RESET);
    gb_tables_reset();
    expect_gb_tables("after a second reset", 1'b0);
  endtask

  // GB_STEP follows the write rule of the VF table, checked in the access phase
  task automatic step_refused(input string what, input logic [31:0] value,
                              input logic [31:0] kept);
    logic [31:0] vf_entry;
    write_reg(GB_STEP, value, 1'b1);
    write_reg(GB_STEP, value, 1'b1, 4'b0001);
    read_reg(DVFS_VF + 14'd8, vf_entry);
    write_reg(DVFS_VF + 14'd8, ~vf_entry, 1'b1);
    if (gb_step !== gb_step_t'(kept)) fail({"step changed at the port ", what});
    expect_reg({"GB_STEP kept ", what}, GB_STEP, kept);
    expect_reg({"DVFS_VF(2) kept ", what}, DVFS_VF + 14'd8, vf_entry);
  endtask

  task automatic test_gb_step();
    $display("[%0d] GB_STEP with the sequencer idle", cycle);
    write_reg(GB_STEP, 32'h13);
    expect_reg("GB_STEP idle", GB_STEP, 32'h13);
    check("step at the port", 32'(gb_step), 32'h13);

    $display("[%0d] GB_STEP with DVFS enabled", cycle);
    write_reg(DVFS_CTRL, 1);
    step_refused("while enabled", 5, 32'h13);
    write_reg(DVFS_CTRL, 0);
    write_reg(GB_STEP, 32'h07);
    expect_reg("GB_STEP after the disable", GB_STEP, 32'h07);

    $display("[%0d] GB_STEP while busy", cycle);
    dvfs_busy = 1'b1;
    step_refused("while busy", 9, 32'h07);
    dvfs_busy = 1'b0;

    $display("[%0d] GB_STEP with a domain in error", cycle);
    vreg_err[NV-1] = 1'b1;
    step_refused("with a regulator error", 9, 32'h07);
    vreg_err = '0;
    pll_err[NF-1] = 1'b1;
    step_refused("with a PLL error", 9, 32'h07);
    pll_err = '0;
    vreg_err[0] = 1'b1;
    pll_err[0]  = 1'b1;
    step_refused("with both errors", 9, 32'h07);
    vreg_err = '0;
    pll_err  = '0;
    write_reg(GB_STEP, 32'h1F);
    expect_reg("GB_STEP after the errors", GB_STEP, 32'h1F);

    // The rule is read in the access phase, as for the VF table
    $display("[%0d] busy changing between the setup and access phases", cycle);
    drive_setup(1'b1, GB_STEP, 32'h02);
    drive_access();
    dvfs_busy = 1'b1;
    #1;
    if (!pready || !pslverr) fail("GB_STEP write not refused by busy in the access phase");
    drive_idle();
    expect_reg("GB_STEP kept by busy in the access phase", GB_STEP, 32'h1F);
    drive_setup(1'b1, GB_STEP, 32'h03);
    drive_access();
    dvfs_busy = 1'b0;
    #1;
    if (!pready || pslverr) fail("GB_STEP write refused after busy fell");
    drive_idle();
    expect_reg("GB_STEP written after busy fell", GB_STEP, 32'h03);
    check("step at the port after busy fell", 32'(gb_step), 32'h03);
    drive_setup(1'b1, GB_STEP, 32'h04);
    drive_access();
    vreg_err[1] = 1'b1;
    #1;
    if (!pready || !pslverr) fail("GB_STEP write not refused by an error in the access phase");
    drive_idle();
    vreg_err = '0;
    expect_reg("GB_STEP kept by an error in the access phase", GB_STEP, 32'h03);

    $display("[%0d] other settings stay writable while DVFS runs", cycle);
    write_reg(DVFS_CTRL, 1);
    dvfs_busy = 1'b1;
    write_reg(GB_CTRL, 1);
    write_reg(GB_MAX, 3);
    expect_reg("GB_CTRL while DVFS runs", GB_CTRL, 1);
    expect_reg("GB_MAX while DVFS runs", GB_MAX, 3);
    dvfs_busy = 1'b0;
    write_reg(DVFS_CTRL, 0);
  endtask

  // Shadow copies, commit with the epoch group, pending refusals and held reads
  task automatic test_gb_tables();
    logic [31:0] data;
    logic [31:0] weight;
    logic [31:0] vsq;
    int          boundary;
    gb_tables_reset();

    $display("[%0d] write every entry of both table parts", cycle);
    for (int i = 0; i < GB_NENTRY; i++) begin
      data = $urandom;
      write_reg(GB_EST_SCALE + addr_t'(4 * i), data);
      scale_shadow[i] = data & 32'hFFF;
      data = $urandom;
      write_reg(ALLOC_VSQ_GB + addr_t'(4 * i), data);
      vsq_shadow[i] = data & 32'hFFFF;
    end
    write_reg(GB_EST_SCALE + 14'd20, 32'h0ABC);
    scale_shadow[5] = 32'hABC;
    write_reg(GB_EST_SCALE + 14'd20, 32'hFFFF_F5FF, 1'b0, 4'b0010);
    scale_shadow[5] = 32'h5BC;
    write_reg(ALLOC_VSQ_GB + 14'd188, 32'h1234_5678, 1'b0, 4'b1101);
    vsq_shadow[47] = (vsq_shadow[47] & 32'hFF00) | 32'h78;
    expect_gb_tables("before the commit");

    $display("[%0d] no load without a commit", cycle);
    wait_next_epoch();
    wait_next_epoch();
    expect_gb_tables("two boundaries without a commit");

    // Commit with an estimator weight and an allocator row of level 0
    $display("[%0d] commit with the estimator and allocator tables", cycle);
    weight = 32'h5A5;
    vsq = 32'hBEEF;
    write_reg(EST_WEIGHT + 14'd12, weight);
    write_reg(ALLOC_VSQ + 14'd8, vsq);
    write_reg(LIM_COMMIT, 1);
    write_reg(GB_EST_SCALE, 32'h111, 1'b1);
    write_reg(ALLOC_VSQ_GB + 14'd4, 32'h222, 1'b1, 4'b0001);
    write_reg(GB_HIGH, 9);
    expect_reg("GB_HIGH while pending", GB_HIGH, 9);
    boundary = (cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES;
    wait_cycle(boundary);
    expect_gb_tables("in the boundary cycle", 1'b0);
    check("EST_WEIGHT(3) in the boundary cycle", 32'(est_cfg.weight[0][3]), 0);
    check("ALLOC_VSQ(2) in the boundary cycle", 32'(alloc_cfg.vsq[2]), 0);
    expect_reg("GB_EST_SCALE(5) read in the boundary cycle", GB_EST_SCALE + 14'd20, 32'h400);
    gb_tables_commit();
    wait_cycle(boundary + 3);
    expect_gb_tables("after the boundary");
    check("EST_WEIGHT(3) after the boundary", 32'(est_cfg.weight[0][3]), weight);
    check("ALLOC_VSQ(2) after the boundary", 32'(alloc_cfg.vsq[2]), vsq);
    read_reg(LIM_PENDING, data);
    check("epoch group applied", data[0], 0);

    $display("[%0d] commit that lands in the boundary cycle", cycle);
    wait_cycle(cycle + 4000);
    write_reg(GB_EST_SCALE + 14'd188, 32'h0FED);
    scale_shadow[47] = 32'hFED;
    boundary = (cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES;
    wait_cycle(boundary - 1);
    write_reg(LIM_COMMIT, 1);
    read_reg(LIM_PENDING, data);
    check("epoch group pending after a boundary commit", data[0], 1);
    expect_gb_tables("after a commit in the boundary cycle", 1'b0);
    wait_cycle(boundary + EPOCH_CYCLES + 1);
    gb_tables_commit();
    expect_gb_tables("at the boundary after");

    // A table read held for its access phase stays on its own page
    $display("[%0d] held reads on the other pages", cycle);
    read_reg(GB_EST_SCALE + 14'd20, data);
    check("GB_EST_SCALE(5)", data, scale_active[5]);
    expect_reg("WARN_LEVEL after a table read", WARN_LEVEL, 2);
    expect_reg("ID after a table read", ID, 32'h4C41_5401);
    read_reg(ALLOC_VSQ_GB + 14'd188, data);
    expect_reg("GB_CALM after a table read", GB_CALM, 4);
    read_reg(ALLOC_VSQ_GB + 14'd188, data);
    write_reg(GB_PERIOD, 32'h0000_0021, 1'b0, 4'b0001);
    expect_reg("GB_PERIOD merged after a table read", GB_PERIOD, 32'h21);
    read_reg(EST_WEIGHT + 14'd12, data);
    check("EST_WEIGHT(3) on the main page", data, weight);
    expect_reg("GB_SEVERE after a main table read", GB_SEVERE, 0);
    read_reg(EST_WEIGHT + 14'd12, data);
    write_reg(GB_LOW, 32'h0000_0000, 1'b0, 4'b0010);
    expect_reg("GB_LOW merged after a main table read", GB_LOW, 0);
    read_reg(GB_EST_SCALE + 14'd20, data);
    write_reg(DRP_RELEASE_DWELL, 32'h0000_0000, 1'b0, 4'b0010);
    expect_reg("DRP_RELEASE_DWELL merged after a guardband table read", DRP_RELEASE_DWELL, 16);
    write_reg(EST_WEIGHT + 14'd12, 32'h0);
    read_reg(ALLOC_VSQ_GB + 14'd4, data);
    write_reg(ALLOC_VSQ_GB + 14'd4, 32'h0000_9900, 1'b0, 4'b0010);
    vsq_shadow[1] = (vsq_shadow[1] & 32'h00FF) | 32'h9900;
    read_reg(EST_WEIGHT + 14'd12, data);
    write_reg(GB_EST_SCALE + 14'd4, 32'h0000_0300, 1'b0, 4'b0010);
    scale_shadow[1] = (scale_shadow[1] & 32'h0FF) | 32'h300;
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    gb_tables_commit();
    expect_gb_tables("after strobe merges across pages");
  endtask

  // Lock groups of the page
  task automatic gb_locked_writes(input string what, input int bit_index);
    logic [31:0] old_value;
    logic [31:0] data;
    int          count;
    count = 0;
    foreach (map[i]) begin
      if (map[i].addr < GB_CTRL || lock_bit(map[i].addr) != bit_index) continue;
      read_reg(map[i].addr, old_value);
      write_reg(map[i].addr, ~old_value & map[i].bits, 1'b1);
      write_reg(map[i].addr, ~old_value & map[i].bits, 1'b1, 4'b0001);
      read_reg(map[i].addr, data);
      check($sformatf("0x%04h kept %s", map[i].addr, what), data, old_value);
      count++;
    end
    $display("[%0d] %0d guardband registers refused %s", cycle, count, what);
    if (count != (bit_index == LOCK_DVFS ? GB_NSETTING : GB_NENTRY)) begin
      fail($sformatf("%0d registers refused %s", count, what));
    end
  endtask

  task automatic test_gb_lock();
    $display("[%0d] the other lock bits leave the page writable", cycle);
    write_reg(LOCK, 32'h0F);
    write_reg(GB_CTRL, 1);
    write_reg(GB_STEP, 5);
    write_reg(GB_EST_SCALE, 32'h321);
    write_reg(ALLOC_VSQ_GB + 14'h80, 32'h4321);
    expect_reg("GB_CTRL under the other locks", GB_CTRL, 1);
    expect_reg("GB_STEP under the other locks", GB_STEP, 5);

    $display("[%0d] commit before LOCK.EST and LOCK.ALLOC", cycle);
    do_reset();
    write_reg(GB_EST_SCALE + 14'd8, 32'h123);
    write_reg(ALLOC_VSQ_GB + 14'd8, 32'h4567);
    write_reg(LIM_COMMIT, 1);
    write_reg(LOCK, 32'h30);
    gb_locked_writes("under LOCK.EST while pending", LOCK_EST);
    gb_locked_writes("under LOCK.ALLOC while pending", LOCK_ALLOC);
    wait_next_epoch();
    expect_reg("GB_EST_SCALE(2) applied under its lock", GB_EST_SCALE + 14'd8, 32'h123);
    expect_reg("ALLOC_VSQ_GB(2) applied under its lock", ALLOC_VSQ_GB + 14'd8, 32'h4567);
    check("scale at the port", 32'(gb_scale[1][2]), 32'h123);
    check("vsq at the port", 32'(gb_vsq[1][2]), 32'h4567);
    write_reg(GB_CTRL, 1);
    write_reg(GB_STEP, 6);
    expect_reg("GB_STEP under LOCK.EST and LOCK.ALLOC", GB_STEP, 6);

    $display("[%0d] LOCK.DVFS", cycle);
    do_reset();
    write_reg(LOCK, 32'h40);
    gb_locked_writes("under LOCK.DVFS", LOCK_DVFS);
    write_reg(GB_EST_SCALE + 14'd12, 32'h0AA);
    write_reg(ALLOC_VSQ_GB + 14'd12, 32'h0BB);
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    expect_reg("GB_EST_SCALE(3) under LOCK.DVFS", GB_EST_SCALE + 14'd12, 32'h0AA);
    expect_reg("ALLOC_VSQ_GB(3) under LOCK.DVFS", ALLOC_VSQ_GB + 14'd12, 32'h0BB);

    $display("[%0d] counter clears and reads under every lock", cycle);
    write_reg(LOCK, 32'h7F);
    gb_raise_evt = 16'h0001;
    gb_lower_evt = 16'h8000;
    @(negedge clk);
    gb_raise_evt = '0;
    gb_lower_evt = '0;
    expect_reg("GB_RAISES(0) under the locks", GB_RAISES, 1);
    expect_reg("GB_LOWERS(15) under the locks", GB_LOWERS + 14'h3C, 1);
    write_reg(GB_RAISES, 0);
    write_reg(GB_LOWERS + 14'h3C, 32'hFFFF_FFFF);
    expect_reg("GB_RAISES(0) cleared under the locks", GB_RAISES, 0);
    expect_reg("GB_LOWERS(15) cleared under the locks", GB_LOWERS + 14'h3C, 0);
    gb_level = '1;
    expect_reg("GB_LEVELS under the locks", GB_LEVELS, 32'hFFFF_FFFF);
    gb_level = '0;
  endtask

  // Raise and lower counters, their clears and the GB_MAX_RAISE interrupt
  task automatic gb_pulse_cycle(input logic [NCLUSTER-1:0] raise,
                                input logic [NCLUSTER-1:0] lower);
    gb_raise_evt = raise;
    gb_lower_evt = lower;
    @(negedge clk);
    gb_raise_evt = '0;
    gb_lower_evt = '0;
  endtask

  task automatic expect_gb_counters(input string what, input int raises[NCLUSTER],
                                    input int lowers[NCLUSTER]);
    for (int k = 0; k < NCLUSTER; k++) begin
      expect_reg($sformatf("GB_RAISES(%0d) %s", k, what), GB_RAISES + addr_t'(4 * k),
                 32'(raises[k]));
      expect_reg($sformatf("GB_LOWERS(%0d) %s", k, what), GB_LOWERS + addr_t'(4 * k),
                 32'(lowers[k]));
    end
  endtask

  task automatic test_gb_counters();
    int unsigned seed;
    int          raises     [NCLUSTER];
    int          lowers     [NCLUSTER];
    logic [NCLUSTER-1:0] raise;
    logic [NCLUSTER-1:0] lower;
    int          pulse_cycle;
    seed = seed_stimulus();

    $display("[%0d] random pulses for 300 cycles, seed %0d", cycle, seed);
    foreach (raises[k]) begin
      raises[k] = 0;
      lowers[k] = 0;
    end
    for (int n = 0; n < 300; n++) begin
      raise = NCLUSTER'($urandom & $urandom);
      lower = NCLUSTER'($urandom & $urandom);
      foreach (raises[k]) begin
        raises[k] += int'(raise[k]);
        lowers[k] += int'(lower[k]);
      end
      gb_pulse_cycle(raise, lower);
    end
    expect_gb_counters("after random pulses", raises, lowers);

    $display("[%0d] read in the pulse cycle and after", cycle);
    gb_lower_evt[4] = 1'b1;
    fork
      begin
        @(negedge clk);
        gb_lower_evt = '0;
      end
    join_none
    expect_reg("GB_LOWERS(4), setup in the pulse cycle", GB_LOWERS + 14'd16, 32'(lowers[4]));
    lowers[4]++;
    expect_reg("GB_LOWERS(4), setup after the pulse", GB_LOWERS + 14'd16, 32'(lowers[4]));

    $display("[%0d] clear with any data and strobes", cycle);
    write_reg(GB_RAISES + 14'd4, 32'h0, 1'b0, 4'h0);
    raises[1] = 0;
    write_reg(GB_LOWERS + 14'd60, 32'hFFFF_FFFF);
    lowers[15] = 0;
    write_reg(GB_RAISES + 14'd60, 32'h0000_0001, 1'b0, 4'b1000);
    raises[15] = 0;
    expect_gb_counters("after clears", raises, lowers);

    $display("[%0d] clear and pulse of the same counter", cycle);
    for (int s = 0; s < 2; s++) begin
      addr_t counter;
      counter = (s == 0 ? GB_RAISES : GB_LOWERS) + 14'd24;

      // Pulse in the access phase, counted after the clear
      drive_setup(1'b1, counter, 32'h0);
      drive_access();
      if (s == 0) gb_raise_evt[6] = 1'b1;
      else gb_lower_evt[6] = 1'b1;
      gb_raise_evt[11] = 1'b1;
      drive_idle();
      gb_raise_evt = '0;
      gb_lower_evt = '0;
      raises[11]++;
      expect_reg("counter 6 after a clear with a pulse", counter, 1);

      // Pulse in the setup phase, counted before the clear
      if (s == 0) gb_raise_evt[6] = 1'b1;
      else gb_lower_evt[6] = 1'b1;
      drive_setup(1'b1, counter, 32'h0);
      drive_access();
      gb_raise_evt = '0;
      gb_lower_evt = '0;
      drive_idle();
      expect_reg("counter 6 after a pulse in the setup phase", counter, 0);
    end
    raises[6] = 0;
    lowers[6] = 0;
    expect_gb_counters("after clears with pulses", raises, lowers);

    $display("[%0d] saturation of every counter", cycle);
    gb_raise_evt = '1;
    gb_lower_evt = '1;
    repeat (65540) @(negedge clk);
    gb_raise_evt = '0;
    gb_lower_evt = '0;
    foreach (raises[k]) begin
      raises[k] = 32'hFFFF;
      lowers[k] = 32'hFFFF;
    end
    expect_gb_counters("saturated", raises, lowers);
    gb_pulse_cycle('1, '1);
    expect_gb_counters("one pulse past saturation", raises, lowers);
    drive_setup(1'b1, GB_RAISES + 14'd8, 32'h0);
    drive_access();
    gb_raise_evt[2] = 1'b1;
    drive_idle();
    gb_raise_evt = '0;
    raises[2] = 1;
    write_reg(GB_LOWERS + 14'd8, 32'h0);
    lowers[2] = 0;
    expect_gb_counters("cleared after saturation", raises, lowers);

    $display("[%0d] GB_MAX_RAISE interrupt", cycle);
    expect_reg("IRQ_STATUS after the counter pulses", IRQ_STATUS, 0);
    write_reg(IRQ_ENABLE, 1 << IRQ_GB_MAX_RAISE);
    expect_reg("IRQ_ENABLE bit 12", IRQ_ENABLE, 1 << IRQ_GB_MAX_RAISE);
    pulse_cycle = cycle;
    gb_max_evt = 1'b1;
    fork
      begin
        @(negedge clk);
        gb_max_evt = 1'b0;
      end
    join_none
    expect_reg("IRQ_STATUS, setup in the pulse cycle", IRQ_STATUS, 0);
    expect_reg("IRQ_STATUS after the pulse", IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);
    if (irq_rise_cycle != pulse_cycle + 1) begin
      fail($sformatf("o_irq rose in cycle %0d, pulse in %0d", irq_rise_cycle, pulse_cycle));
    end
    expect_irq("after the pulse", 1'b1);
    drive_setup(1'b1, IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);
    drive_access();
    gb_max_evt = 1'b1;
    drive_idle();
    gb_max_evt = 1'b0;
    expect_reg("GB_MAX_RAISE set wins over its clear", IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);
    write_reg(IRQ_STATUS, 32'hFFFF_EFFF);
    expect_reg("GB_MAX_RAISE kept by a clear of the other bits", IRQ_STATUS,
               1 << IRQ_GB_MAX_RAISE);
    write_reg(IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);
    expect_reg("IRQ_STATUS cleared", IRQ_STATUS, 0);
    @(negedge clk);
    expect_irq("after the clear", 1'b0);
    gb_max_evt = 1'b1;
    @(negedge clk);
    gb_max_evt = 1'b0;
    write_reg(IRQ_ENABLE, 0);
    @(negedge clk);
    expect_irq("after the disable", 1'b0);
    expect_reg("GB_MAX_RAISE set while disabled", IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);
    write_reg(GB_RAISES, 0);
    expect_reg("IRQ_STATUS kept by a counter clear", IRQ_STATUS, 1 << IRQ_GB_MAX_RAISE);

    $display("[%0d] reset clears the counters and the interrupt", cycle);
    gb_pulse_cycle('1, '1);
    do_reset();
    foreach (raises[k]) begin
      raises[k] = 0;
      lowers[k] = 0;
    end
    expect_gb_counters("after reset", raises, lowers);
    expect_reg("IRQ_STATUS after reset", IRQ_STATUS, 0);
  endtask

  // Reset in the middle of page traffic and the first accesses after it
  task automatic test_gb_reset();
    logic [31:0] values[GB_NSETTING];
    logic [31:0] data;
    int          zeros [NCLUSTER];

    $display("[%0d] first access after reset", cycle);
    read_reg(GB_PERIOD, data);
    if (cycle != 2) fail("first read did not start in cycle 0");
    check("GB_PERIOD in cycle 0", data, 16);
    do_reset();
    write_reg(GB_STEP, 32'h0A);
    if (cycle != 2) fail("first write did not start in cycle 0");
    expect_reg("GB_STEP written from cycle 0", GB_STEP, 32'h0A);

    // An access phase in cycle 0 whose setup phase fell in reset
    $display("[%0d] access phase in cycle 0", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    drive_setup(1'b1, GB_LOW, 32'h33);
    @(negedge clk);
    rst_n = 1'b1;
    penable = 1'b1;
    #1;
    if (!pready || !pslverr) fail("access phase in cycle 0 not refused");
    drive_idle();
    expect_reg("GB_LOW after the refused access", GB_LOW, 0);

    $display("[%0d] traffic on the page", cycle);
    for (int i = 0; i < GB_NSETTING; i++) write_reg(gb_setting_addr(i), 32'hFFFF_FFFF);
    for (int i = 0; i < GB_NENTRY; i += 7) begin
      write_reg(GB_EST_SCALE + addr_t'(4 * i), 32'h7);
      write_reg(ALLOC_VSQ_GB + addr_t'(4 * i), 32'h7);
    end
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    write_reg(GB_EST_SCALE, 32'h9);
    write_reg(LIM_COMMIT, 1);
    write_reg(IRQ_ENABLE, 1 << IRQ_GB_MAX_RAISE);
    gb_max_evt = 1'b1;
    gb_pulse_cycle('1, 16'h00FF);
    gb_max_evt = 1'b0;
    expect_reg("pending before the reset", LIM_PENDING, 32'b111);
    expect_irq("before the reset", 1'b1);

    // Reset in the access phase of a write, with pulses held through it
    $display("[%0d] reset in the access phase of a write", cycle);
    drive_setup(1'b1, GB_HIGH, 32'h5);
    drive_access();
    rst_n = 1'b0;
    gb_raise_evt = '1;
    #1;
    if (pready || pslverr) fail("response in a reset cycle");
    repeat (3) @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    gb_raise_evt = '0;
    rst_n = 1'b1;
    #1;
    expect_irq("in cycle 0 after the reset", 1'b0);
    values = GB_RESET;
    expect_gb_settings("after the reset", values);
    foreach (zeros[k]) zeros[k] = 0;
    expect_gb_counters("after the reset", zeros, zeros);
    expect_reg("nothing pending after the reset", LIM_PENDING, 0);
    expect_reg("IRQ_STATUS after the reset", IRQ_STATUS, 0);
    gb_tables_reset();
    expect_gb_tables("after the reset");
    write_reg(LIM_COMMIT, 1);
    wait_next_epoch();
    expect_gb_tables("after a commit of the reset shadows");
  endtask

  // Run the selected test
  initial begin
    string name;
    errors       = 0;
    rst_n        = 1'b0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    drp_cross    = '0;
    evt_code     = '0;
    evt_time     = '0;
    drp_tripped  = '0;
    grp_level    = '0;
    cur_trip     = '0;
    cur_hold     = '0;
    cur_latest   = '0;
    therm_latest = '0;
    therm_over   = '0;
    tlm_missing  = '0;
    tlm_oos      = '0;
    cap_integ    = '0;
    cap_headroom = '0;
    dvfs_busy    = 1'b0;
    vreg_err     = '0;
    pll_err      = '0;
    warn_flag    = '0;
    warn_fast    = '0;
    warn_slow    = '0;
    warn_trip_evt = '0;
    warn_hit_evt = '0;
    warn_unwarned_evt = '0;
    gb_level     = '0;
    gb_vlevel    = '0;
    gb_count     = '0;
    gb_calm      = '0;
    gb_severe    = '0;
    gb_period_left = '0;
    gb_raise_evt = '0;
    gb_lower_evt = '0;
    gb_max_evt   = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "reset";
    if (name inside {"alloc_target", "alloc_floor", "alloc_floor_cfg"}) begin
      watchdog_limit = ALLOC_MAX_CYCLES;
    end
    if (name inside {"warn_counters", "warn_pages", "gb_counters"}) begin
      watchdog_limit = WARN_MAX_CYCLES;
    end
    if ($value$plusargs("GRANT_CYCLE=%d", grant_epoch_cycle)) begin
      if (grant_epoch_cycle < ALLOC_GRANT_CYCLE || grant_epoch_cycle > ALLOC_GRANT_LAST) begin
        fail($sformatf("grant cycle %0d outside %0d to %0d", grant_epoch_cycle, ALLOC_GRANT_CYCLE,
                       ALLOC_GRANT_LAST));
      end
    end
    $display("[0] test %s", name);
    build_map();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (name)
      "reset": test_reset();
      "build_id": test_build_id();
      "strobe": test_strobe();
      "errors": test_errors();
      "commit": begin
        test_commit();
        wait_cycle(35000);
        check_boundaries();
      end
      "irq": test_irq();
      "regmap": test_regmap();
      "read_hold": test_read_hold();
      "lock": test_lock();
      "lock_pending": test_lock_pending();
      "evtlog": test_evtlog();
      "manual": test_manual();
      "telemetry": test_telemetry();
      "alloc_target": test_alloc_target();
      "alloc_floor": test_alloc_floor();
      "alloc_floor_cfg": test_alloc_floor_cfg();
      "warn_access": test_warn_access();
      "warn_lock": test_warn_lock();
      "warn_status": test_warn_status();
      "warn_counters": test_warn_counters();
      "warn_pages": test_warn_pages();
      "gb_access": test_gb_access();
      "gb_step": test_gb_step();
      "gb_tables": test_gb_tables();
      "gb_lock": test_gb_lock();
      "gb_counters": test_gb_counters();
      "gb_reset": test_gb_reset();
      default: fail($sformatf("unknown test %s", name));
    endcase
    lat_unit_pkg::finish_test(errors);
  end

  lat_unit_coverage u_coverage (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

endmodule
