// Random run of the formal harnesses with their concurrent assertions bound
module klv_formal_sim;

  localparam int CYCLES = 20000;
  localparam int RESET_CYCLES = 4;

  logic clk;
  logic rst_n;

  logic buffer_write_request;
  logic buffer_write_queue;
  logic buffer_write_meta;
  logic [1:0] buffer_write_data;
  logic buffer_read_request;
  logic buffer_read_queue;
  logic buffer_track_first;
  logic buffer_track_second;

  logic [3:0] arbiter_request;
  logic arbiter_advance;

  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_tail;
  logic [klv_pkg::NUM_VCS-1:0] output_drain;
  logic [klv_pkg::NUM_VCS-1:0] output_return_credit;
  logic output_link_request;
  klv_pkg::sclass_t [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_class;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::REQCOUNT_W-1:0] output_reqcount;

  logic [klv_pkg::TILE_COLS-1:0] switch_send_request;
  logic [klv_pkg::TILE_COLS-1:0] switch_send_elsewhere;
  klv_pkg::vc_t [klv_pkg::TILE_COLS-1:0] switch_send_vc;
  logic [klv_pkg::TILE_COLS-1:0] switch_send_tail;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::ROW_W-1:0] switch_send_row;
  klv_pkg::vc_t [klv_pkg::TILE_COLS-1:0] switch_send_out_vc;
  klv_pkg::sclass_t [klv_pkg::TILE_COLS-1:0] switch_send_class;
  logic [klv_pkg::TILE_COLS-1:0][1:0] switch_send_data;
  logic [klv_pkg::TILE_COLS-1:0] switch_send_old;
  logic [klv_pkg::TILE_COLS-1:0] switch_track;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] switch_column_read;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] switch_column_blocked;

  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_arrive;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_arrive_tail;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::ROW_W-1:0] subswitch_arrive_row;
  klv_pkg::vc_t [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_arrive_out_vc;
  klv_pkg::sclass_t [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_arrive_class;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_arrive_old;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::RBUF_CNT_W-1:0] subswitch_queue_count;

  logic [klv_pkg::NUM_PORTS-1:0] router_send_request;
  klv_pkg::vc_t [klv_pkg::NUM_PORTS-1:0] router_send_vc;
  logic [klv_pkg::NUM_PORTS-1:0][1:0] router_send_length;
  klv_pkg::port_t [klv_pkg::NUM_PORTS-1:0] router_send_port;
  logic [klv_pkg::NUM_PORTS-1:0] router_send_bad_route;
  klv_pkg::sclass_t [klv_pkg::NUM_PORTS-1:0] router_send_class;
  logic [klv_pkg::NUM_PORTS-1:0] router_send_ordered;
  logic [klv_pkg::NUM_PORTS-1:0][0:0] router_send_data;
  logic [klv_pkg::NUM_PORTS-1:0] router_track_first;
  logic [klv_pkg::NUM_PORTS-1:0] router_track_second;
  logic [klv_pkg::NUM_PORTS-1:0][klv_pkg::NUM_VCS-1:0] router_down_grant;
  logic [klv_pkg::NUM_PORTS-1:0][klv_pkg::NUM_VCS-1:0] router_down_free;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("klv_formal_sim: %0d cycles PASS", CYCLES);
    $finish;
  end

  // Stimulus, changed away from the sampling edge
  always @(negedge clk) begin
    buffer_write_request <= 1'($urandom);
    buffer_write_queue <= 1'($urandom);
    buffer_write_meta <= 1'($urandom);
    buffer_write_data <= 2'($urandom);
    buffer_read_request <= ($urandom % 4) != 0;
    buffer_read_queue <= 1'($urandom);
    buffer_track_first <= ($urandom % 8) == 0;
    buffer_track_second <= ($urandom % 4) == 0;
    arbiter_request <= 4'($urandom) & 4'($urandom);
    arbiter_advance <= ($urandom % 3) != 0;
    output_arrive <= $bits(output_arrive)'($urandom);
    output_arrive_tail <= $bits(
        output_arrive_tail
    )'($urandom) & $bits(
        output_arrive_tail
    )'($urandom);
    output_drain <= $bits(output_drain)'($urandom);
    output_return_credit <= $bits(output_return_credit)'($urandom);
    output_link_request <= ($urandom % 64) != 0;
    output_arrive_class <= $bits(output_arrive_class)'($urandom);
    for (int k = 0; k < klv_pkg::TILE_ROWS; k++) begin
      for (int w = 0; w < klv_pkg::NUM_VCS; w++) begin
        output_reqcount[k][w] <= klv_pkg::REQCOUNT_W'($urandom % (klv_pkg::TILE_COLS + 1));
      end
    end
    switch_send_request <= $bits(switch_send_request)'($urandom);
    switch_send_elsewhere <= ($urandom % 5 == 0) ? $bits(switch_send_elsewhere)'($urandom) : '0;
    switch_send_vc <= $bits(switch_send_vc)'($urandom);
    switch_send_tail <= $bits(switch_send_tail)'($urandom) & $bits(switch_send_tail)'($urandom);
    switch_send_row <= $bits(switch_send_row)'($urandom);
    switch_send_out_vc <= $bits(switch_send_out_vc)'($urandom);
    switch_send_class <= $bits(switch_send_class)'($urandom);
    switch_send_data <= $bits(switch_send_data)'($urandom);
    switch_send_old <= ($urandom % 6 == 0) ? $bits(switch_send_old)'($urandom) : '0;
    switch_track <= ($urandom % 8 == 0) ? $bits(switch_track)'($urandom) : '0;
    switch_column_read <= $bits(
        switch_column_read
    )'($urandom) & $bits(
        switch_column_read
    )'($urandom);
    switch_column_blocked <= $bits(
        switch_column_blocked
    )'($urandom) & $bits(
        switch_column_blocked
    )'($urandom);
    subswitch_arrive <= $bits(subswitch_arrive)'($urandom);
    subswitch_arrive_tail <= $bits(
        subswitch_arrive_tail
    )'($urandom) & $bits(
        subswitch_arrive_tail
    )'($urandom);
    subswitch_arrive_row <= $bits(subswitch_arrive_row)'($urandom);
    subswitch_arrive_out_vc <= $bits(subswitch_arrive_out_vc)'($urandom);
    subswitch_arrive_class <= $bits(subswitch_arrive_class)'($urandom);
    subswitch_arrive_old <= ($urandom % 6 == 0) ? $bits(subswitch_arrive_old)'($urandom) : '0;
    subswitch_queue_count <= $bits(subswitch_queue_count)'($urandom);
    router_send_request <= $bits(router_send_request)'($urandom);
    router_send_vc <= $bits(router_send_vc)'($urandom);
    router_send_length <= $bits(router_send_length)'($urandom);
    router_send_port <= $bits(router_send_port)'($urandom);
    router_send_bad_route <= ($urandom % 6 == 0) ? $bits(router_send_bad_route)'($urandom) : '0;
    router_send_class <= $bits(router_send_class)'($urandom);
    router_send_ordered <= $bits(router_send_ordered)'($urandom);
    router_send_data <= $bits(router_send_data)'($urandom);
    router_track_first <= ($urandom % 8 == 0) ? $bits(router_track_first)'($urandom) : '0;
    router_track_second <= $bits(router_track_second)'($urandom);
    router_down_grant <= $bits(router_down_grant)'($urandom);
    router_down_free <= $bits(router_down_free)'($urandom);
  end

  klv_formal_vc_buffer u_vc_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_request(buffer_write_request),
      .write_queue  (buffer_write_queue),
      .write_meta   (buffer_write_meta),
      .write_data   (buffer_write_data),
      .read_request (buffer_read_request),
      .read_queue   (buffer_read_queue),
      .track_first  (buffer_track_first),
      .track_second (buffer_track_second)
  );

  klv_formal_rr_arbiter u_rr_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arbiter_request),
      .advance(arbiter_advance)
  );

  klv_formal_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_request (1'b1),
      .arrive       (output_arrive),
      .arrive_tail  (output_arrive_tail),
      .drain        (output_drain),
      .return_credit(output_return_credit),
      .arrive_class (output_arrive_class),
      .reqcount     (output_reqcount)
  );

  klv_formal_output #(
      .LINK_TOGGLE(1'b1)
  ) u_output_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_request (output_link_request),
      .arrive       (output_arrive),
      .arrive_tail  (output_arrive_tail),
      .drain        (output_drain),
      .return_credit(output_return_credit),
      .arrive_class (output_arrive_class),
      .reqcount     (output_reqcount)
  );

  klv_formal_switch u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .send_request  (switch_send_request),
      .send_elsewhere(switch_send_elsewhere),
      .send_vc       (switch_send_vc),
      .send_tail     (switch_send_tail),
      .send_row      (switch_send_row),
      .send_out_vc   (switch_send_out_vc),
      .send_class    (switch_send_class),
      .send_data     (switch_send_data),
      .send_old      (switch_send_old),
      .track         (switch_track),
      .column_read   (switch_column_read),
      .column_blocked(switch_column_blocked)
  );

  klv_formal_subswitch u_subswitch (
      .clk           (clk),
      .rst_n         (rst_n),
      .arrive        (subswitch_arrive),
      .arrive_tail   (subswitch_arrive_tail),
      .arrive_row    (subswitch_arrive_row),
      .arrive_out_vc (subswitch_arrive_out_vc),
      .arrive_class  (subswitch_arrive_class),
      .arrive_old    (subswitch_arrive_old),
      .queue_count   (subswitch_queue_count),
      .column_read   (switch_column_read),
      .column_blocked(switch_column_blocked)
  );

  klv_formal_router u_router (
      .clk           (clk),
      .rst_n         (rst_n),
      .send_request  (router_send_request),
      .send_vc       (router_send_vc),
      .send_length   (router_send_length),
      .send_port     (router_send_port),
      .send_bad_route(router_send_bad_route),
      .send_class    (router_send_class),
      .send_ordered  (router_send_ordered),
      .send_data     (router_send_data),
      .track_first   (router_track_first),
      .track_second  (router_track_second),
      .down_grant    (router_down_grant),
      .down_free     (router_down_free)
  );

endmodule
