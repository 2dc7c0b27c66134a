// Lowest and highest set bit of one beat, found by a balanced tree.
module slx_stage_scan #(
    parameter int unsigned Width = 128,  // power of two
    localparam int unsigned IndexBits = $clog2(Width)
) (
    input  logic [    Width-1:0] data_i,
    output logic                 nonzero_o,
    output logic [IndexBits-1:0] low_o,      // trailing zero count
    output logic [IndexBits-1:0] high_o      // position of the highest set bit
);

  if (Width < 2 || (Width & (Width - 1)) != 0) begin : gen_width_check
    $fatal(1, "slx_stage_scan: Width %0d must be a power of two of at least 2", Width);
  end

  // TREE
  // Each level halves the node count and adds one index bit, so the depth is
  // log2(Width) two-input muxes instead of a priority chain.
  for (genvar level = 0; level <= IndexBits; level++) begin : gen_level
    localparam int unsigned Nodes = Width >> level;

    logic [Nodes-1:0] any;
    logic [IndexBits-1:0] low[Nodes];
    logic [IndexBits-1:0] high[Nodes];

    if (level == 0) begin : gen_leaf
      assign any = data_i;
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        assign low[node]  = '0;
        assign high[node] = '0;
      end
    end else begin : gen_join
      for (genvar node = 0; node < Nodes; node++) begin : gen_node
        localparam logic [IndexBits-1:0] Half = IndexBits'(1) << (level - 1);

        logic lower_any;
        logic upper_any;
        logic [IndexBits-1:0] lower_low;
        logic [IndexBits-1:0] upper_low;
        logic [IndexBits-1:0] lower_high;
        logic [IndexBits-1:0] upper_high;

        assign lower_any  = gen_level[level-1].any[2*node];
        assign upper_any  = gen_level[level-1].any[2*node+1];
        assign lower_low  = gen_level[level-1].low[2*node];
        assign upper_low  = gen_level[level-1].low[2*node+1];
        assign lower_high = gen_level[level-1].high[2*node];
        assign upper_high = gen_level[level-1].high[2*node+1];

        assign any[node]  = lower_any | upper_any;
        assign low[node]  = lower_any ? lower_low : (upper_low | Half);
        assign high[node] = upper_any ? (upper_high | Half) : lower_high;
      end
    end
  end

  assign nonzero_o = gen_level[IndexBits].any[0];
  assign low_o = gen_level[IndexBits].low[0];
  assign high_o = gen_level[IndexBits].high[0];

endmodule
