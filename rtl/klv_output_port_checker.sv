// Credit and link framing checks for the output port
module klv_output_port_checker
  import klv_pkg::*;
#(
    parameter  int CREDIT_W    = 9,
    parameter  int MAX_CREDITS = 256,
    localparam int SHADOW_W    = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             link_up,
    input logic [NUM_VCS-1:0]               tx_credit,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_q,
    input logic [NUM_VCS-1:0]               spend,
    input logic                             tx_valid,
    input logic                             tx_head,
    input logic                             tx_tail,
    input logic                             tx_poison,
    input vc_t                              tx_vc,
    input logic                             drain
);

  logic                             in_reset;
  logic                             tx_live;
  logic [NUM_VCS-1:0][SHADOW_W-1:0] shadow_q;
  logic [NUM_VCS-1:0]               open_q;

  assign in_reset = !rst_n;
  assign tx_live  = tx_valid && link_up;

  // A drain may close a packet with an error tail that has no credit
  logic tx_error_tail;

  assign tx_error_tail = tx_live && tx_tail && tx_poison && !tx_head;

  // Credits seen at the pins less flits sent, and packets open on the wire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      open_q   <= '0;
    end else begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (!link_up) begin
          shadow_q[w] <= '0;
          open_q[w]   <= 1'b0;
        end else begin
          shadow_q[w] <= shadow_q[w] + SHADOW_W'(tx_credit[w])
                         - SHADOW_W'(tx_live && tx_vc == vc_t'(w) && shadow_q[w] != '0);
          if (tx_live && tx_vc == vc_t'(w)) begin
            open_q[w] <= tx_head ? !tx_tail : (open_q[w] && !tx_tail);
          end
        end
      end
    end
  end

  for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
    credit_in_range :
    assert property (@(posedge clk) disable iff (in_reset) int'(credit_q[w]) <= MAX_CREDITS)
    else $error("output credit counter of VC %0d at %0d", w, credit_q[w]);

    spend_with_credit :
    assert property (@(posedge clk) disable iff (in_reset)
        spend[w] && link_up |-> credit_q[w] != '0)
    else $error("output spends a credit of VC %0d at zero", w);
  end

  no_spend_on_drain_pick :
  assert property (@(posedge clk) disable iff (in_reset) drain || $past(drain) |-> spend == '0)
  else $error("output spends a credit on a flit picked in drain mode");

  send_only_while_up :
  assert property (@(posedge clk) disable iff (in_reset) tx_valid |-> $past(link_up))
  else $error("output sent a flit while the link was down");

  send_with_pin_credit :
  assert property (@(posedge clk) disable iff (in_reset)
      tx_live && !tx_error_tail |-> shadow_q[tx_vc] != '0)
  else $error("output sent on VC %0d with no credit from the partner", tx_vc);

  // Two cycles into drain mode the picks made before it are out, and only
  // error tails may follow
  only_error_tails_in_drain :
  assert property (@(posedge clk) disable iff (in_reset)
      tx_valid && $past(drain, 1) && $past(drain, 2) |-> tx_tail && tx_poison && !tx_head)
  else $error("output sent a flit other than an error tail in drain mode");

  head_opens_packet :
  assert property (@(posedge clk) disable iff (in_reset) tx_live && tx_head |-> !open_q[tx_vc])
  else $error("head on VC %0d inside an open packet", tx_vc);

  body_inside_packet :
  assert property (@(posedge clk) disable iff (in_reset) tx_live && !tx_head |-> open_q[tx_vc])
  else $error("body or tail on VC %0d with no open packet", tx_vc);


  // Corner cases reached
  error_tail_sent :
  cover property (@(posedge clk) disable iff (in_reset) tx_error_tail);

  drain_with_packet_on_wire :
  cover property (@(posedge clk) disable iff (in_reset) $rose(drain) && (open_q != '0));

  head_follows_tail_on_vc :
  cover property (@(posedge clk) disable iff (in_reset) tx_live && tx_head && $past(
      tx_live && tx_tail
  ) && (tx_vc == $past(
      tx_vc
  )));

endmodule

bind klv_output_port klv_output_port_checker #(
    .CREDIT_W   (CREDIT_W),
    .MAX_CREDITS(MAX_CREDITS)
) u_output_port_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .link_up  (link_up),
    .tx_credit(tx_credit),
    .credit_q (credit_q),
    .spend    (spend),
    .tx_valid (tx_valid),
    .tx_head  (tx_head),
    .tx_tail  (tx_tail),
    .tx_poison(tx_poison),
    .tx_vc    (tx_vc),
    .drain    (drain_q)
);
