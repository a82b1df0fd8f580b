module cln_map_chain_max4 #(
    parameter SC_W   = 19,
    parameter NODE_W = 24
) (
    // {valid, lane, score} each, node 0 in the low bits
    input  wire [4*NODE_W-1:0] max_nodes,
    output wire [  NODE_W-1:0] max_node
);

  // the lower node wins ties, as it holds the larger j
  function automatic beats;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    begin
      beats = high[NODE_W-1] &&
          (!low[NODE_W-1] || $signed(high[SC_W-1:0]) > $signed(low[SC_W-1:0]));
    end
  endfunction

  wire [NODE_W-1:0] max_node_0 = max_nodes[0+:NODE_W];
  wire [NODE_W-1:0] max_node_1 = max_nodes[NODE_W+:NODE_W];
  wire [NODE_W-1:0] max_node_2 = max_nodes[2*NODE_W+:NODE_W];
  wire [NODE_W-1:0] max_node_3 = max_nodes[3*NODE_W+:NODE_W];

  // pairs, then the pair winners
  wire [NODE_W-1:0] max_low = beats(max_node_0, max_node_1) ? max_node_1 : max_node_0;
  wire [NODE_W-1:0] max_high = beats(max_node_2, max_node_3) ? max_node_3 : max_node_2;

  assign max_node = beats(max_low, max_high) ? max_high : max_low;

endmodule
