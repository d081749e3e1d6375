// RAM wrapper without contents for the mutant proofs, read by the Verilog front end of the proof
// tool for its anyseq attribute. A read returns any data and parity result, and the harness gives
// both copies the same ones while it proves that their requests are equal.
module pfd_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata,
    output wire                     perr
);

  (* anyseq *) wire [WIDTH-1:0] any_rdata;
  (* anyseq *) wire any_perr;

  assign rdata = any_rdata;
  assign perr  = any_perr;

endmodule
