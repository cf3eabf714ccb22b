// Tracked-flit checks of the VC buffer harness, for simulation
module klv_formal_vc_buffer_checker #(
    parameter int NUM_QUEUES = 2,
    parameter int WIDTH      = 2,
    parameter int META_W     = 1,
    parameter int COUNT_W    = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_QUEUES-1:0][COUNT_W-1:0] occupancy,
    input logic [NUM_QUEUES-1:0][COUNT_W-1:0] model_count,
    input logic [NUM_QUEUES-1:0]              front_valid,
    input logic [NUM_QUEUES-1:0]              model_front,
    input logic [     WIDTH-1:0]              read_data,
    input logic [    META_W-1:0]              read_meta,
    input logic [    META_W-1:0]              tracked_front_meta,
    input logic                               first_check,
    input logic                               first_at_front,
    input logic [     WIDTH-1:0]              first_data,
    input logic [    META_W-1:0]              first_meta,
    input logic                               second_check,
    input logic [     WIDTH-1:0]              second_data,
    input logic [    META_W-1:0]              second_meta
);

  occupancy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == model_count)
  else $error("VC buffer occupancy differs from the shadow count");

  front_matches :
  assert property (@(posedge clk) disable iff (!rst_n) front_valid == model_front)
  else $error("VC buffer front valid differs from the shadow count");

  first_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_check |-> (read_data == first_data) && (read_meta == first_meta))
  else $error("first tracked flit lost, duplicated or corrupted");

  second_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_check |-> (read_data == second_data) && (read_meta == second_meta))
  else $error("second tracked flit lost, reordered or corrupted");

  first_front :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_at_front |-> (tracked_front_meta == first_meta))
  else $error("first tracked flit not at the front of its queue");

endmodule

bind klv_formal_vc_buffer klv_formal_vc_buffer_checker #(
    .NUM_QUEUES(NUM_QUEUES),
    .WIDTH     (WIDTH),
    .META_W    (META_W),
    .COUNT_W   (COUNT_W)
) u_formal_vc_buffer_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .occupancy         (occupancy),
    .model_count       (model_count_q),
    .front_valid       (front_valid),
    .model_front       (model_front),
    .read_data         (read_data),
    .read_meta         (read_meta),
    .tracked_front_meta(front_meta[tracked_queue_q]),
    .first_check       (first_q.check),
    .first_at_front    ((first_q.state == TRACK_WAITING) && (first_q.ahead == '0)),
    .first_data        (first_q.data),
    .first_meta        (first_q.meta),
    .second_check      (second_q.check),
    .second_data       (second_q.data),
    .second_meta       (second_q.meta)
);
