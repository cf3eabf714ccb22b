// Maximal-length Galois LFSR
//
// The register shifts right and XORs the feedback mask into it when the bit
// shifted out is set, which walks all 2^WIDTH - 1 nonzero values. A SEED of
// zero would lock the register at zero, so it is replaced by one.
module klv_lfsr #(
    parameter int               WIDTH = 16,
    parameter logic [WIDTH-1:0] SEED  = WIDTH'(1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    output logic [WIDTH-1:0] value
);

  // Primitive polynomials, one mask bit per tap below x^WIDTH
  function automatic logic [31:0] feedback_mask(input int width);
    case (width)
      2: return 32'h0000_0003;
      3: return 32'h0000_0006;
      4: return 32'h0000_000C;
      5: return 32'h0000_0014;
      6: return 32'h0000_0030;
      7: return 32'h0000_0060;
      8: return 32'h0000_00B8;
      9: return 32'h0000_0110;
      10: return 32'h0000_0240;
      11: return 32'h0000_0500;
      12: return 32'h0000_0829;
      13: return 32'h0000_100D;
      14: return 32'h0000_2015;
      15: return 32'h0000_6000;
      16: return 32'h0000_D008;
      17: return 32'h0001_2000;
      18: return 32'h0002_0400;
      19: return 32'h0004_0023;
      20: return 32'h0009_0000;
      21: return 32'h0014_0000;
      22: return 32'h0030_0000;
      23: return 32'h0042_0000;
      24: return 32'h00E1_0000;
      25: return 32'h0120_0000;
      26: return 32'h0200_0023;
      27: return 32'h0400_0013;
      28: return 32'h0900_0000;
      29: return 32'h1400_0000;
      30: return 32'h2000_0029;
      31: return 32'h4800_0000;
      32: return 32'h8020_0003;
      default: return 32'h0000_0000;
    endcase
  endfunction

  localparam logic [WIDTH-1:0] MASK = WIDTH'(feedback_mask(WIDTH));
  localparam logic [WIDTH-1:0] RESET_VALUE = (SEED == '0) ? WIDTH'(1) : SEED;

  if (WIDTH < 2 || WIDTH > 32) begin : g_width_check
    $error("klv_lfsr supports WIDTH from 2 to 32");
  end

  logic [WIDTH-1:0] state_q;
  logic [WIDTH-1:0] state_next;

  assign state_next = (state_q >> 1) ^ (state_q[0] ? MASK : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RESET_VALUE;
    end else if (advance) begin
      state_q <= state_next;
    end
  end

  assign value = state_q;

endmodule
