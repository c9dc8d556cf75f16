// Pipelined adder tree

module gbf_das_tree #(
    parameter LEAVES = 1024,
    parameter IN_W   = 18,
    parameter SIGNED = 1
) (
    input  wire                           clk,
    input  wire [        LEAVES*IN_W-1:0] tree_in,
    output wire [IN_W+$clog2(LEAVES)-1:0] tree_sum
);

  localparam integer LEVELS = $clog2(LEAVES);

  // A register follows every second level and the last one, which keeps a
  // stage to two additions.
  localparam integer LEVELS_PER_STAGE = 2;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = LEAVES >> level;
      localparam integer NODE_W = IN_W + level;
      localparam integer CHILD_W = NODE_W - 1;
      localparam integer REGISTERED = ((level > 0) &&
          ((level % LEVELS_PER_STAGE == 0) || (level == LEVELS))) ? 1 : 0;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [NODE_W-1:0] value;

        if (level == 0) begin : g_leaf
          assign value = tree_in[node*IN_W+:IN_W];
        end else begin : g_add
          wire [CHILD_W-1:0] left = g_level[level-1].g_node[2*node].value;
          wire [CHILD_W-1:0] right = g_level[level-1].g_node[2*node+1].value;
          wire left_ext = (SIGNED != 0) ? left[CHILD_W-1] : 1'b0;
          wire right_ext = (SIGNED != 0) ? right[CHILD_W-1] : 1'b0;
          wire [NODE_W-1:0] sum = {left_ext, left} + {right_ext, right};

          if (REGISTERED != 0) begin : g_reg
            reg [NODE_W-1:0] sum_q;

            always @(posedge clk) begin
              sum_q <= sum;
            end

            assign value = sum_q;
          end else begin : g_comb
            assign value = sum;
          end
        end
      end
    end
  endgenerate

  assign tree_sum = g_level[LEVELS].g_node[0].value;

endmodule
