// A head waits for an output VC held by a long class-3 packet that drains at 1/137 of the link;
// escalation must lift the owner. The owner comes once from another row, where the head waits
// at the output only, and once from a row-mate, where the head waits first at the subswitch
// for the column VC and then at the output.
`include "age_path_helpers.svh"

localparam int AgeOwnerWarmUp = 400;
localparam int AgeOwnerLimit = 20_000;
localparam int AgeOwnerWeight[NUM_SCLASSES] = '{128, 8, 4, 1};

task automatic age_owner_case(input string name, input bit row_mate);
  int taken[$];
  int rows[$];
  int senders[$];
  int output_port;
  int input_port;
  int owner_port;
  int loader[2];
  int owner;
  int head;

  output_port = age_draw(taken, rows);
  taken.push_back(output_port);
  rows.push_back(output_port / TILE_COLS);
  input_port = age_draw(taken, rows);
  taken.push_back(input_port);
  if (row_mate) begin
    do owner_port = input_port / TILE_COLS * TILE_COLS + rand_range(0, TILE_COLS - 1);
    while (owner_port == input_port);
    rows.push_back(input_port / TILE_COLS);
  end else begin
    rows.push_back(input_port / TILE_COLS);
    owner_port = age_draw(taken, rows);
  end
  taken.push_back(owner_port);
  rows.push_back(owner_port / TILE_COLS);
  for (int k = 0; k < 2; k++) begin
    loader[k] = age_draw(taken, rows);
    taken.push_back(loader[k]);
  end
  senders = '{input_port, owner_port, loader[0], loader[1]};
  age_fabric(senders);
  $display("%s: input %0d, owner from %0d, output %0d, loaders %0d %0d", name, input_port,
           owner_port, output_port, loader[0], loader[1]);

  // Classes 0 and 1 load the output on link VCs 1 and 2
  age_flow_add(loader[0], 1, 0, output_port);
  age_flow_add(loader[1], 2, 1, output_port);
  age_flows_start();
  tb_wait(AgeOwnerWarmUp);

  // The class-3 owner takes link VC 0, then the class-0 head asks for it
  owner = age_packet(owner_port, 0, 3, output_port);
  sb_queue_packet(owner);
  age_wait_head_out(owner, AgeOwnerLimit, name);
  head = age_packet(input_port, 0, 0, output_port);
  sb_queue_packet(head);
  age_wait_head_out(head, AgeOwnerLimit, name);
  $display("%s", $sformatf({"%s: head %0d arrived at %0d, left at %0d, waited %0d cycles from ",
                            "its input-queue front; owner's head left at %0d"}, name, head,
                           pkt_head_cycle[head], pkt_out_head_cycle[head], age_head_wait_of(head),
                           pkt_out_head_cycle[owner]));
  tb_figure({name, "_head_wait_from_front"}, real'(age_head_wait_of(head)),
            "<=", real'(AGE_THRESHOLD_MIN + 64));

  age_flows_stop();
  tb_drain(AgeOwnerLimit);
endtask

task automatic test_age_slow_owner();
  hs_class_weights(AgeOwnerWeight);
  age_wait_start(AGE_THRESHOLD_MIN);
  age_owner_case("age_slow_owner_other_row", 1'b0);
  age_owner_case("age_slow_owner_row_mate", 1'b1);
  age_check("age_slow_owner");
endtask
