// Matcher argmax tree

module pgh_match_argmax #(
    parameter int unsigned Count = 8,
    parameter int unsigned KeyWidth = 8,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input logic [Count-1:0] valid_i,
    input logic [Count-1:0][KeyWidth-1:0] key_i,
    output logic found_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = (Count > 1) ? $clog2(Count) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  logic [Leaves-1:0] node_valid[Levels+1];
  logic [Leaves-1:0][KeyWidth-1:0] node_key[Levels+1];
  logic [Leaves-1:0][IndexWidth-1:0] node_index[Levels+1];

  // Play off pairs, ties to the lower index
  always_comb begin
    for (int level = 0; level <= Levels; level++) begin
      node_valid[level] = '0;
      node_key[level]   = '0;
      node_index[level] = '0;
    end

    for (int leaf = 0; leaf < Count; leaf++) begin
      node_valid[0][leaf] = valid_i[leaf];
      node_key[0][leaf]   = key_i[leaf];
      node_index[0][leaf] = IndexWidth'(leaf);
    end

    for (int level = 0; level < Levels; level++) begin
      for (int node = 0; node < (Leaves >> (level + 1)); node++) begin
        if (node_valid[level][2*node+1] &&
            (!node_valid[level][2*node] ||
             node_key[level][2*node+1] > node_key[level][2*node])) begin
          node_valid[level+1][node] = 1'b1;
          node_key[level+1][node]   = node_key[level][2*node+1];
          node_index[level+1][node] = node_index[level][2*node+1];
        end else begin
          node_valid[level+1][node] = node_valid[level][2*node];
          node_key[level+1][node]   = node_key[level][2*node];
          node_index[level+1][node] = node_index[level][2*node];
        end
      end
    end
  end

  assign found_o = node_valid[Levels][0];
  assign index_o = node_index[Levels][0];

endmodule
