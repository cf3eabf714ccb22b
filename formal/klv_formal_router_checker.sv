// Packet, order, ownership and credit checks of the router harness, for simulation
module klv_formal_router_checker
  import klv_pkg::*;
#(
    parameter int HOLD_W  = 9,
    parameter int OWNER_W = 8
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [NUM_PORTS-1:0]                           tx_first,
    input logic [NUM_PORTS-1:0]                           tx_first_ok,
    input logic                                           first_routable,
    input logic                                           drop_due,
    input logic                                           drop_counted,
    input logic [NUM_PORTS-1:0]                           tx_second,
    input logic                                           first_ordered,
    input logic                                           first_closed,
    input logic                                           row_fits,
    input logic                                           row_credit_ok,
    input logic                                           column_fits,
    input logic                                           column_credit_ok,
    input logic                                           column_head_ok,
    input logic                                           column_owner_ok,
    input logic                                           row_balanced,
    input logic                                           column_balanced,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] held,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] queued,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]              tx_on_vc,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]              granted_zero,
    input logic [NUM_PORTS-1:0]                           tx_head,
    input logic [NUM_PORTS-1:0][OWNER_W-1:0]              tx_owner,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0]              link_open,
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0][OWNER_W-1:0] link_owner
);

  tracked_leaves_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|tx_first) |-> first_routable && (|(tx_first & tx_first_ok)))
  else $error("router: tracked packet flit out of place, duplicated, corrupted or not dropped");

  tracked_on_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tx_first))
  else $error("router: tracked packet on ports %b at once", tx_first);

  tracked_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) drop_due |-> drop_counted)
  else $error("router: unroutable tracked packet not counted at its input");

  flow_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((|tx_second) && first_ordered && first_routable) |-> first_closed)
  else $error("router: ordered packet left before the packet ahead of it in its flow");

  row_buses_fit :
  assert property (@(posedge clk) disable iff (!rst_n) row_fits)
  else $error("router: a row buffer is over its slots or shared pool");

  row_credits_for_flits :
  assert property (@(posedge clk) disable iff (!rst_n) row_credit_ok)
  else $error("router: row buffer credit for no flit");

  column_buffers_fit :
  assert property (@(posedge clk) disable iff (!rst_n) column_fits)
  else $error("router: a column buffer is over its slots or shared pool");

  column_credits_for_flits :
  assert property (@(posedge clk) disable iff (!rst_n) column_credit_ok)
  else $error("router: column buffer credit for no flit");

  column_head_on_free_vc :
  assert property (@(posedge clk) disable iff (!rst_n) column_head_ok)
  else $error("router: column VC head inside a packet or body outside one");

  column_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) column_owner_ok)
  else $error("router: column VC carries a flit of another packet");

  row_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) row_balanced)
  else $error("router: a row-bus sender's count differs from the flits and credits in the loop");

  column_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) column_balanced)
  else $error("router: a subswitch's count differs from the flits in the column buffer loop");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      input_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          held[p][v] + queued[p][v] <= HOLD_W'(ALLOTMENT_RESET))
      else
        $error(
            "router: port %0d VC %0d has %0d credits out and %0d flits in",
            p,
            v,
            held[p][v],
            queued[p][v]
        );

      output_credit_held :
      assert property (@(posedge clk) disable iff (!rst_n) tx_on_vc[p][v] |-> !granted_zero[p][v])
      else $error("router: port %0d sent on VC %0d without a credit", p, v);

      link_head_on_free_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_on_vc[p][v] |-> tx_head[p] == !link_open[p][v])
      else $error("router: port %0d VC %0d head inside a packet or body outside one", p, v);

      link_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          (tx_on_vc[p][v] && link_open[p][v]) |-> tx_owner[p] == link_owner[p][v])
      else $error("router: port %0d VC %0d carries a flit of another packet", p, v);
    end
  end

endmodule

bind klv_formal_router klv_formal_router_checker #(
    .HOLD_W (HOLD_W),
    .OWNER_W(OWNER_W)
) u_formal_router_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tx_first        (tx_first),
    .tx_first_ok     (tx_first_ok),
    .first_routable  (first_routable_q),
    .drop_due        (drop_due_q[DROP_DELAY-1]),
    .drop_counted    (reason_event[first_source_q][klv_pkg::REASON_UNROUTABLE]),
    .tx_second       (tx_second),
    .first_ordered   (first_ordered_q),
    .first_closed    (first_closed_q),
    .row_fits        (&row_fits),
    .row_credit_ok   (&row_credit_ok),
    .column_fits     (&column_fits),
    .column_credit_ok(&column_credit_ok),
    .column_head_ok  (&column_head_ok),
    .column_owner_ok (&column_owner_ok),
    .row_balanced    (&row_balanced),
    .column_balanced (&column_balanced),
    .held            (held_q),
    .queued          (inside_q),
    .tx_on_vc        (tx_on_vc),
    .granted_zero    (granted_zero),
    .tx_head         (tx_head),
    .tx_owner        (tx_owner),
    .link_open       (link_open_q),
    .link_owner      (link_owner_q)
);
