// Allocator adder tree
module lat_alloc_sum #(
    parameter int N  = 16,
    parameter int IW = 16,
    parameter int OW = 22
) (
    input  logic                  i_clk,
    input  logic [ N-1:0][IW-1:0] i_data,
    output logic [OW-1:0]         o_sum
);

  localparam int RADIX = 4;

  // Count the nodes of one stage
  function automatic int stage_count(int stage);
    int count;
    count = N;
    for (int s = 0; s <= stage; s++) begin
      count = (count + RADIX - 1) / RADIX;
    end
    return count;
  endfunction

  // Count the stages down to one node
  function automatic int stage_total();
    int count;
    int stages;
    count  = N;
    stages = 0;
    while (count > 1 || stages == 0) begin
      count  = (count + RADIX - 1) / RADIX;
      stages = stages + 1;
    end
    return stages;
  endfunction

  // Place each stage after the previous ones
  function automatic int stage_offset(int stage);
    int offset;
    offset = 0;
    for (int s = 0; s < stage; s++) begin
      offset = offset + stage_count(s);
    end
    return offset;
  endfunction

  localparam int STAGES = stage_total();
  localparam int NODES = stage_offset(STAGES);

  logic [NODES-1:0][OW-1:0] node_r;

  // Add groups of four, one stage a cycle
  // The nodes have no reset, because every user takes the sum exactly the tree's depth after
  // feeding it known lanes.
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      for (int g = 0; g < stage_count(s); g++) begin
        logic [OW-1:0] acc;
        acc = '0;
        for (int i = 0; i < RADIX; i++) begin
          if (s == 0) begin
            if (g * RADIX + i < N) begin
              acc = acc + OW'(i_data[g*RADIX+i]);
            end
          end else if (g * RADIX + i < stage_count(s - 1)) begin
            acc = acc + node_r[stage_offset(s-1)+g*RADIX+i];
          end
        end
        node_r[stage_offset(s)+g] <= acc;
      end
    end
  end

  assign o_sum = node_r[NODES-1];

endmodule
