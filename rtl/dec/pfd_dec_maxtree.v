module pfd_dec_maxtree (
    clk,
    values,
    valid,
    max_value,
    max_valid
);

  parameter integer INPUTS = 128;
  parameter integer WIDTH = 16;
  // bit k set: the outputs of level k + 1 are registered (level 1 combines input pairs)
  parameter integer CUTS = 0;

  localparam integer LEVELS = $clog2(INPUTS);
  localparam integer NODES = 2 * INPUTS - 1;

  input wire clk;
  input wire [INPUTS*WIDTH-1:0] values;
  input wire [INPUTS-1:0] valid;
  output wire [WIDTH-1:0] max_value;
  output wire max_valid;

  // heap order: node n at offset n - 1, children 2n and 2n + 1, inputs at nodes INPUTS and up
  wire [NODES*WIDTH-1:0] node_value;
  wire [      NODES-1:0] node_valid;

  assign node_value[(INPUTS-1)*WIDTH+:INPUTS*WIDTH] = values;
  assign node_valid[INPUTS-1+:INPUTS] = valid;

  genvar node;

  generate
    if ((1 << LEVELS) != INPUTS) begin : g_error
      pfd_dec_maxtree_needs_power_of_two_inputs u_error ();
    end

    for (node = 1; node < INPUTS; node = node + 1) begin : g_node
      localparam integer LEVEL = LEVELS - ($clog2(node + 1) - 1);
      localparam integer LEFT = 2 * node - 1;
      localparam integer RIGHT = 2 * node;

      wire [WIDTH-1:0] left = node_value[LEFT*WIDTH+:WIDTH];
      wire [WIDTH-1:0] right = node_value[RIGHT*WIDTH+:WIDTH];
      wire [WIDTH-1:0] difference = left - right;
      wire take_right = node_valid[RIGHT] && (!node_valid[LEFT] || difference[WIDTH-1]);
      wire [WIDTH-1:0] larger = take_right ? right : left;
      wire any_valid = node_valid[LEFT] || node_valid[RIGHT];

      if (((CUTS >> (LEVEL - 1)) & 1) != 0) begin : g_register
        reg [WIDTH-1:0] larger_q;
        reg             any_valid_q;

        always @(posedge clk) begin
          larger_q    <= larger;
          any_valid_q <= any_valid;
        end

        assign node_value[(node-1)*WIDTH+:WIDTH] = larger_q;
        assign node_valid[node-1] = any_valid_q;
      end else begin : g_wire
        assign node_value[(node-1)*WIDTH+:WIDTH] = larger;
        assign node_valid[node-1] = any_valid;
      end
    end
  endgenerate

  assign max_value = node_value[0+:WIDTH];
  assign max_valid = node_valid[0];

endmodule
