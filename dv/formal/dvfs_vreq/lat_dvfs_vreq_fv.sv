// Handshake engine bound proof
module lat_dvfs_vreq_fv (
    input logic i_clk,
    input logic i_rst_n,

    // Free domain and device side
    input logic       i_start,
    input logic [7:0] i_code,
    input logic       i_ack,
    input logic       i_err_clr,

    // Settings, held constant after the first cycle
    input logic [15:0] i_timeout,
    input logic [15:0] i_gap
);

  localparam int SETTING_MAX = 5;
  localparam int COUNT_W = 8;

  logic               init_r = 1'b0;
  logic               rst_n;
  logic [       15:0] timeout_r;
  logic [       15:0] gap_r;
  logic [       15:0] timeout_eff;
  logic [       15:0] gap_eff;

  logic               req;
  logic [        7:0] code;
  logic               idle;
  logic               busy;
  logic               err;
  logic               acked;
  logic               unexpected;

  logic [COUNT_W-1:0] high_r;
  logic [COUNT_W-1:0] high_now;
  logic [COUNT_W-1:0] run_r;
  logic [COUNT_W-1:0] run_now;
  logic [COUNT_W-1:0] busy_r;
  logic [COUNT_W-1:0] busy_now;
  logic               started_r;
  logic [COUNT_W-1:0] req_bound;
  logic [COUNT_W-1:0] run_bound;
  logic [COUNT_W-1:0] busy_bound;

  // Force reset in the first cycle, free afterwards
  always_ff @(posedge i_clk) begin
    init_r <= 1'b1;
    if (!init_r) begin
      timeout_r <= i_timeout;
      gap_r     <= i_gap;
    end
  end

  assign rst_n = init_r && i_rst_n;
  assign timeout_eff = (i_timeout == '0) ? 16'd1 : i_timeout;
  assign gap_eff = (i_gap == '0) ? 16'd1 : i_gap;

  // Engine under proof
  lat_dvfs_hs #(
      .CODE_W (8),
      .COUNT_W(16)
  ) u_hs (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_timeout   (i_timeout),
      .i_gap       (i_gap),
      .i_start     (i_start),
      .i_code      (i_code),
      .i_err_clr   (i_err_clr),
      .o_idle      (idle),
      .o_busy      (busy),
      .o_err       (err),
      .o_acked     (acked),
      .o_unexpected(unexpected),
      .o_req       (req),
      .o_code      (code),
      .i_ack       (i_ack)
  );

  // Bounds in cycles
  assign req_bound = COUNT_W'(timeout_eff);
  assign run_bound = COUNT_W'(6 * timeout_eff + gap_eff);
  assign busy_bound = COUNT_W'(6 * timeout_eff + 2 * gap_eff);

  // Count the request high, the handshake since its start and any busy stretch
  assign high_now = req ? high_r + 1'b1 : '0;
  assign run_now = (busy && started_r) ? run_r + 1'b1 : '0;
  assign busy_now = busy ? busy_r + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      high_r    <= '0;
      run_r     <= '0;
      busy_r    <= '0;
      started_r <= 1'b0;
    end else begin
      high_r <= high_now;
      run_r  <= run_now;
      busy_r <= busy_now;
      if (i_start && idle) begin
        started_r <= 1'b1;
      end else if (!busy) begin
        started_r <= 1'b0;
      end
    end
  end

  // Environment
  always_comb begin
    assume (i_timeout <= 16'(SETTING_MAX));
    assume (i_gap <= 16'(SETTING_MAX));
    if (init_r) begin
      assume (i_timeout == timeout_r);
      assume (i_gap == gap_r);
    end
    if (!idle) begin
      assume (!i_start);
    end
  end

  // A request is acknowledged or withdrawn within the timeout
  a_req_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n) high_now <= req_bound);

  // A started handshake ends in idle or error within its bound
  a_handshake_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n) run_now <= run_bound);

  // No stretch of activity outlasts the longest path
  a_busy_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n) busy_now <= busy_bound);

  // The request never rises with the acknowledge last seen high
  logic req_q;
  logic ack_q;
  always_ff @(posedge i_clk) begin
    req_q <= rst_n && req;
    ack_q <= i_ack;
  end

  a_rise_after_low :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(req && !req_q && ack_q));

  // Reachability of both outcomes
  c_acked :
  cover property (@(posedge i_clk) disable iff (!rst_n) acked && started_r);

  c_error_after_start :
  cover property (@(posedge i_clk) disable iff (!rst_n) err && (run_r == run_bound));

endmodule
