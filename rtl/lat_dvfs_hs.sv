// DVFS four-phase handshake engine
module lat_dvfs_hs #(
    parameter int CODE_W  = 8,
    parameter int COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings of this cycle
    input logic [COUNT_W-1:0] i_timeout,
    input logic [COUNT_W-1:0] i_gap,

    // Domain side
    input  logic              i_start,
    input  logic [CODE_W-1:0] i_code,
    input  logic              i_err_clr,
    output logic              o_idle,
    output logic              o_busy,
    output logic              o_err,
    output logic              o_acked,
    output logic              o_unexpected,

    // Device side, acknowledge already synchronized
    output logic              o_req,
    output logic [CODE_W-1:0] o_code,
    input  logic              i_ack
);

  typedef enum logic [2:0] {
    ST_GAP  = 3'd0,
    ST_LOW  = 3'd1,
    ST_IDLE = 3'd2,
    ST_RISE = 3'd3,
    ST_FALL = 3'd4,
    ST_ERR  = 3'd5
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic retry_r;
  logic retry_nxt;
  logic held_r;
  logic held_nxt;
  logic [CODE_W-1:0] code_r;
  logic [CODE_W-1:0] code_nxt;
  logic spurious_r;
  logic spurious_nxt;
  logic req_r;

  logic timed;
  logic [COUNT_W:0] count_inc;
  logic gap_end;
  logic phase_end;
  logic waiting_high;
  logic waiting_low;
  logic timeout;
  logic leave;

  // Count cycles in the current state
  assign count_inc = {1'b0, count_r} + 1'b1;
  assign gap_end = count_inc >= {1'b0, i_gap};
  assign phase_end = count_inc >= {1'b0, i_timeout};
  assign timed = (state_r == ST_LOW) || (state_r == ST_RISE) || (state_r == ST_FALL);

  // Decide what each timed state is waiting for
  assign waiting_high = state_r == ST_RISE;
  assign waiting_low = (state_r == ST_LOW) || (state_r == ST_FALL);
  assign timeout = timed && phase_end && ((waiting_high && !i_ack) || (waiting_low && i_ack));

  // End Gap or a timed state by its own rule or a timeout
  assign leave = timeout || (waiting_high && i_ack) || (waiting_low && !i_ack)
      || ((state_r == ST_GAP) && gap_end);

  // Flag a high acknowledge with nothing outstanding
  assign o_unexpected = (state_r == ST_IDLE) && i_ack && !spurious_r;

  always_comb begin
    state_nxt = state_r;
    retry_nxt = retry_r;
    held_nxt = held_r;
    code_nxt = code_r;
    spurious_nxt = spurious_r;

    // Track one flag per high level of the acknowledge
    if (!i_ack) begin
      spurious_nxt = 1'b0;
    end else if (o_unexpected) begin
      spurious_nxt = 1'b1;
    end

    case (state_r)
      ST_GAP: begin
        if (gap_end) begin
          state_nxt = ST_LOW;
        end
      end
      ST_LOW: begin
        if (!i_ack) begin
          state_nxt = held_r ? ST_RISE : ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (i_start) begin
          code_nxt  = i_code;
          held_nxt  = 1'b1;
          state_nxt = i_ack ? ST_LOW : ST_RISE;
        end
      end
      ST_RISE: begin
        if (i_ack) begin
          state_nxt = ST_FALL;
        end
      end
      ST_FALL: begin
        if (!i_ack) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_ERR: begin
        if (i_err_clr) begin
          state_nxt = ST_GAP;
          retry_nxt = 1'b0;
        end
      end
      default: begin
        state_nxt = ST_ERR;
      end
    endcase

    // Withdraw on a timeout, then retry once or give up
    if (timeout) begin
      if (retry_r) begin
        state_nxt = ST_ERR;
        held_nxt  = 1'b0;
      end else begin
        state_nxt = ST_GAP;
        retry_nxt = 1'b1;
      end
    end

    // Forget the handshake once the engine is idle
    if (state_nxt == ST_IDLE) begin
      retry_nxt = 1'b0;
      held_nxt  = 1'b0;
    end
  end

  // Count only in Gap, Low, Rise and Fall, and restart on every change of state
  // The count is zero throughout Idle and Error, so it is decoded without the start, which
  // arrives late and only ever leaves Idle.
  always_comb begin
    count_nxt = '0;
    if (timed || (state_r == ST_GAP)) begin
      if (!leave) begin
        count_nxt = count_inc[COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_GAP;
      count_r    <= '0;
      retry_r    <= 1'b0;
      held_r     <= 1'b0;
      spurious_r <= 1'b0;
      req_r      <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      retry_r    <= retry_nxt;
      held_r     <= held_nxt;
      spurious_r <= spurious_nxt;
      req_r      <= state_nxt == ST_RISE;
    end
  end

  // Hold the code through a reset
  // A device still sees the request high for a few of its own cycles after a reset has lowered
  // it, and may sample the code in any of them, so the code is not reset and changes only at a
  // start. The first start after a reset follows the reset gap.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      code_r <= code_nxt;
    end
  end

  // Outputs
  // Drive the request straight from a flop. It crosses into the device's own
  // clock domain, where a glitch of a state decode could be taken as a request.
  assign o_req   = req_r;
  assign o_code  = code_r;
  assign o_idle  = state_r == ST_IDLE;
  assign o_err   = state_r == ST_ERR;
  assign o_busy  = !o_idle && !o_err;
  assign o_acked = (state_r == ST_RISE) && i_ack;

  // Assertions
`ifndef SYNTHESIS
  // Request flop follows the state
  a_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req == (state_r == ST_RISE));

  // Start only from idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);

  // Request stays high until acknowledged or timed out
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req && !i_ack && !timeout |=> o_req);

  // Request withdrawn once its count reaches the timeout in force
  a_req_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req && (count_inc >= {1'b0, i_timeout}) |=> !o_req);

  // Count the request cycles and keep the longest timeout since it rose
  logic [COUNT_W:0] req_length_r;
  logic [COUNT_W:0] req_length;
  logic [COUNT_W-1:0] timeout_longest_r;
  logic [COUNT_W-1:0] timeout_longest;

  assign req_length = req_length_r + 1'b1;

  always_comb begin
    timeout_longest = (i_timeout == '0) ? COUNT_W'(1) : i_timeout;
    if (timeout_longest_r > timeout_longest) begin
      timeout_longest = timeout_longest_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_req) begin
      req_length_r      <= '0;
      timeout_longest_r <= '0;
    end else begin
      req_length_r      <= req_length;
      timeout_longest_r <= timeout_longest;
    end
  end

  // Request never outlasts the longest timeout in force during its Rise
  a_req_longest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req |-> req_length <= {1'b0, timeout_longest});

  // Code stable while requested
  a_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |=> $stable(o_code) || !o_req);

  // Code loaded only at a start
  // No reset disables this check, because the code must also hold across the reset edge.
  a_code_start_only :
  assert property (@(posedge i_clk) !(i_rst_n && o_idle && i_start) |=> $stable(o_code));

  // Request rises only after a low acknowledge
  a_rise_after_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_req ##1 o_req |-> !$past(i_ack));

  // Timed phases end by their timeout
  a_phase_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timed && phase_end |=> state_r != $past(
      state_r
  ));

  a_gap_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_GAP) && gap_end |=> state_r == ST_LOW);

  // Count held at zero in Idle and Error
  a_count_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_idle || o_err) |-> count_r == '0);
`endif

endmodule
