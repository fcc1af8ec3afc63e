// ============================================================================
// glj_xor_tree.sv
// Balanced XOR reduction of table rows
// ============================================================================

module glj_xor_tree #(
    parameter int ROWS  = 25,
    parameter int WIDTH = 25
) (
    input  logic [WIDTH-1:0] i_rows[ROWS],
    output logic [WIDTH-1:0] o_sum
);

  localparam int LEVELS = (ROWS > 1) ? $clog2(ROWS) : 0;
  localparam int LEAVES = 1 << LEVELS;

  // Written level by level because synthesis runs without logic restructuring,
  // so a chained XOR would stay ROWS deep.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [WIDTH-1:0] node[NODES];

    if (level == 0) begin : g_leaves
      for (genvar leaf = 0; leaf < NODES; leaf++) begin : g_leaf
        if (leaf < ROWS) begin : g_row
          assign node[leaf] = i_rows[leaf];
        end else begin : g_pad
          assign node[leaf] = '0;
        end
      end
    end else begin : g_pairs
      for (genvar pair = 0; pair < NODES; pair++) begin : g_pair
        assign node[pair] = g_level[level-1].node[2*pair] ^ g_level[level-1].node[2*pair+1];
      end
    end
  end

  assign o_sum = g_level[LEVELS].node[0];

endmodule
