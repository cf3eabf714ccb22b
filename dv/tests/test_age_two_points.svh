// A head that waits at its input for the lock on its arrival VC, held by a slow class-3 packet
// of its own input, and then at the output for a link VC held by a slow class-3 packet of
// another row
`include "age_path_helpers.svh"

localparam int AgeTwoRounds = 2;
localparam int AgeTwoWarmUp = 400;
localparam int AgeTwoLimit = 20_000;

// Class 1 loads the first owner's output, where class 3 gets 1/41 of the link, so the lock
// at the input frees within 33 x 41 cycles, below AGE_THRESHOLD_MIN. Class 0 loads the
// measured output, where class 3 gets 1/129 and the second owner would hold the link VC for
// 33 x 129 cycles. The head waits at both points; only a whole-path count escalates it
// within the threshold.
localparam int AgeTwoWeight[NUM_SCLASSES] = '{128, 40, 4, 1};

task automatic age_two_round(input int round);
  int taken[$];
  int senders[$];
  int rows[$];
  int output_port;
  int other_output;
  int input_port;
  int second_sender;
  int loader[4];
  int first_owner;
  int head;
  int second_owner;
  string name;

  name = $sformatf("age_two_points round %0d", round);

  // The measured input and the second owner's input sit in rows of their own, the loaders in
  // further rows
  output_port = age_draw(taken, rows);
  taken.push_back(output_port);
  other_output = age_draw(taken, rows);
  taken.push_back(other_output);
  input_port = age_draw(taken, rows);
  taken.push_back(input_port);
  rows.push_back(input_port / TILE_COLS);
  second_sender = age_draw(taken, rows);
  taken.push_back(second_sender);
  rows.push_back(second_sender / TILE_COLS);
  for (int k = 0; k < 4; k++) begin
    loader[k] = age_draw(taken, rows);
    taken.push_back(loader[k]);
  end
  senders = '{input_port, second_sender, loader[0], loader[1], loader[2], loader[3]};
  age_fabric(senders);
  $display("%s", $sformatf({"%s: input %0d, output %0d with loaders %0d %0d, first owner to ",
                            "%0d with loaders %0d %0d, second owner from %0d"}, name,
                           input_port, output_port, loader[0], loader[1], other_output,
                           loader[2], loader[3], second_sender));

  age_flow_add(loader[0], 1, 0, output_port);
  age_flow_add(loader[1], 2, 0, output_port);
  age_flow_add(loader[2], 1, 1, other_output);
  age_flow_add(loader[3], 2, 1, other_output);
  age_flows_start();
  tb_wait(AgeTwoWarmUp);

  // The second owner takes link VC 0 of the measured output
  second_owner = age_packet(second_sender, 0, 3, output_port);
  sb_queue_packet(second_owner);
  age_wait_head_out(second_owner, AgeTwoLimit, name);

  // The first owner takes the input's lock on VC 0, and the measured head follows it on VC 0
  // in class 0
  first_owner = age_packet(input_port, 0, 3, other_output);
  sb_queue_packet(first_owner);
  while (pkt_state[first_owner] == PKT_QUEUED) @(posedge clk);
  head = age_packet(input_port, 0, 0, output_port);
  sb_queue_packet(head);
  age_wait_head_out(head, AgeTwoLimit, name);
  $display("%s", $sformatf({"%s: head %0d arrived at %0d, left at %0d, waited %0d cycles from ",
                            "its input-queue front; first owner out from %0d, %0d flits out ",
                            "when the head left; second owner out from %0d, %0d flits out"},
                           name, head, pkt_head_cycle[head], pkt_out_head_cycle[head],
                           age_head_wait_of(head), pkt_out_head_cycle[first_owner], pkt_flits_out[first_owner],
                           pkt_out_head_cycle[second_owner], pkt_flits_out[second_owner]));
  tb_figure($sformatf("age_two_points_round%0d_head_wait_from_front", round),
            real'(age_head_wait_of(head)), "<=", real'(AGE_THRESHOLD_MIN + 64));

  age_flows_stop();
  tb_drain(AgeTwoLimit);
endtask

task automatic test_age_two_points();
  hs_class_weights(AgeTwoWeight);
  age_wait_start(AGE_THRESHOLD_MIN);
  for (int round = 0; round < AgeTwoRounds; round++) age_two_round(round);
  age_check("age_two_points");
endtask
