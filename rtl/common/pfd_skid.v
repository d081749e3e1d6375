module pfd_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              main_valid_q;
  reg              skid_valid_q;
  reg              ready_q;
  reg  [WIDTH-1:0] main_data_q;
  reg  [WIDTH-1:0] skid_data_q;
  reg              main_valid_next;
  reg              skid_valid_next;

  wire             push = in_valid && ready_q;
  wire             pop = main_valid_q && out_ready;

  // occupancy
  always @* begin
    main_valid_next = main_valid_q;
    skid_valid_next = skid_valid_q;
    if (skid_valid_q) begin
      if (pop) begin
        skid_valid_next = 1'b0;
      end
    end else if (push && main_valid_q && !pop) begin
      skid_valid_next = 1'b1;
    end else if (push) begin
      main_valid_next = 1'b1;
    end else if (pop) begin
      main_valid_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      main_valid_q <= main_valid_next;
      skid_valid_q <= skid_valid_next;
      ready_q      <= !skid_valid_next;
    end
  end

  // data
  always @(posedge clk) begin
    if (skid_valid_q) begin
      if (pop) begin
        main_data_q <= skid_data_q;
      end
    end else if (push && main_valid_q && !pop) begin
      skid_data_q <= in_data;
    end else if (push) begin
      main_data_q <= in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
