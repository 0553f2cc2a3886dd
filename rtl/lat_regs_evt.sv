// Lock and event log registers
module lat_regs_evt
  import lat_pkg::*;
  import lat_regmap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic [      9:0] i_addr,
    input  logic             i_read_setup,
    output logic             o_hit,
    output logic             o_read_only,
    output logic [     31:0] o_value,
    input  logic             i_write,
    input  logic [NLOCK-1:0] i_set_mask,

    // Lock bits
    output logic [NLOCK-1:0] o_lock,

    // Event log
    output logic                       o_evt_pop,
    output logic                       o_evt_drop_clear,
    input  drp_evt_t                   i_evt_head,
    input  evt_fill_t                  i_evt_fill,
    input  logic      [EVT_DROP_W-1:0] i_evt_dropped
);


  // Byte addresses
  localparam reg_addr_t ADDR_LOCK = 12'h00C;
  localparam reg_addr_t ADDR_DRP_EVENT_LOG = 12'hEC0;
  localparam reg_addr_t ADDR_DRP_EVENT_TS_LO = 12'hEC4;
  localparam reg_addr_t ADDR_DRP_EVENT_TS_HI = 12'hEC8;
  localparam reg_addr_t ADDR_DRP_EVENT_DROPPED = 12'hECC;
  localparam reg_addr_t ADDR_DRP_EVENT_COUNT = 12'hED0;

  // Event word fields
  localparam int EVT_VALID_BIT = 31;
  localparam int EVT_CLUSTER_LSB = 16;

  logic      [NLOCK-1:0] lock_r;
  logic                  evt_held;
  timebase_t             stamp_r;
  logic      [     31:0] head_word;

  assign evt_held = i_evt_fill != '0;

  // Format the oldest entry as the event word
  always_comb begin
    head_word = '0;
    head_word[EVT_VALID_BIT] = 1'b1;
    head_word[EVT_CLUSTER_LSB+:$bits(cluster_t)] = i_evt_head.cluster;
    head_word[$bits(drp_code_t)-1:0] = i_evt_head.code;
  end

  // Read the registers
  always_comb begin
    o_hit       = 1'b1;
    o_read_only = 1'b1;
    o_value     = '0;
    case (i_addr)
      ADDR_LOCK[11:2]: begin
        o_value     = 32'(lock_r);
        o_read_only = 1'b0;
      end
      ADDR_DRP_EVENT_LOG[11:2]:   o_value = evt_held ? head_word : '0;
      ADDR_DRP_EVENT_TS_LO[11:2]: o_value = stamp_r[31:0];
      ADDR_DRP_EVENT_TS_HI[11:2]: o_value = stamp_r[63:32];
      ADDR_DRP_EVENT_DROPPED[11:2]: begin
        o_value     = 32'(i_evt_dropped);
        o_read_only = 1'b0;
      end
      ADDR_DRP_EVENT_COUNT[11:2]: o_value = 32'(i_evt_fill);
      default:                    o_hit = 1'b0;
    endcase
  end

  // Pop at the end of the setup phase of a read that finds an entry
  assign o_evt_pop = i_read_setup && evt_held && (i_addr == ADDR_DRP_EVENT_LOG[11:2]);
  assign o_evt_drop_clear = i_write && (i_addr == ADDR_DRP_EVENT_DROPPED[11:2]);

  // Hold the lock bits and the popped timestamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r  <= '0;
      stamp_r <= '0;
    end else begin
      if (i_write && (i_addr == ADDR_LOCK[11:2])) begin
        lock_r <= lock_r | i_set_mask;
      end
      if (o_evt_pop) begin
        stamp_r <= i_evt_head.stamp;
      end
    end
  end

  assign o_lock = lock_r;

endmodule
