// Two-flop synchronizer
module lat_sync #(
    parameter int WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  // Technology-facing wrapper. A synthesis flow replaces this body with the
  // library's synchronizer cell, so keep any other logic out of this module.
  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
      sync_r <= '0;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // Assertions
`ifndef SYNTHESIS
  a_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> (o_sync == $past(
      i_async, 2
  )));
`endif

endmodule
