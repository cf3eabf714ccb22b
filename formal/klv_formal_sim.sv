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

  logic ibuf_write_request;
  logic ibuf_write_head;
  logic ibuf_write_tail;
  logic ibuf_write_poison;
  klv_pkg::vc_t ibuf_write_vc;
  klv_pkg::port_t ibuf_write_port;
  klv_pkg::vc_t ibuf_write_out_vc;
  klv_pkg::sclass_t ibuf_write_class;
  logic [1:0] ibuf_write_data;
  logic ibuf_bypass_request;
  logic ibuf_pop_request;
  logic [klv_pkg::LIST_W-1:0] ibuf_pop_list;
  logic ibuf_early_request;
  logic [klv_pkg::LIST_W-1:0] ibuf_early_list;
  logic ibuf_trunc_request;
  klv_pkg::vc_t ibuf_trunc_vc;
  logic ibuf_track_first;
  logic ibuf_track_second;

  logic front_send_request;
  klv_pkg::vc_t front_send_vc;
  logic front_send_head;
  logic front_send_tail;
  logic front_send_poison;
  logic [1:0] front_send_length;
  logic front_send_mclass;
  klv_pkg::sclass_t front_send_class;
  logic front_route_drop;
  logic [1:0] front_route_reason;
  klv_pkg::port_t front_route_port;
  klv_pkg::vc_t front_route_vc;
  logic [klv_pkg::NUM_VCS-1:0] front_release_request;
  logic [klv_pkg::NUM_VCS-1:0][2:0] front_allotment;
  logic [klv_pkg::NUM_VCS-1:0][2:0] front_reservation;
  logic [1:0] front_timeout;
  logic [1:0] front_role;

  logic [3:0] arbiter_request;
  logic arbiter_advance;

  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_tail;
  logic [klv_pkg::NUM_VCS-1:0] output_drain;
  logic [klv_pkg::NUM_VCS-1:0] output_return_credit;
  logic output_link_request;
  klv_pkg::sclass_t [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0] output_arrive_class;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::REQCOUNT_W-1:0] output_reqcount;
  logic [klv_pkg::TILE_ROWS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::NUM_SCLASSES-1:0] output_queued;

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
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_lift;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::RBUF_CNT_W-1:0] subswitch_queue_count;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_next_valid;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_next_head;
  logic [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0][klv_pkg::ROW_W-1:0] subswitch_next_row;
  klv_pkg::vc_t [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_next_out_vc;
  klv_pkg::sclass_t [klv_pkg::TILE_COLS-1:0][klv_pkg::NUM_VCS-1:0] subswitch_next_class;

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
    ibuf_write_request <= ($urandom % 4) != 0;
    ibuf_write_head <= 1'($urandom);
    ibuf_write_tail <= ($urandom % 3) == 0;
    ibuf_write_poison <= ($urandom % 8) == 0;
    ibuf_write_vc <= $bits(ibuf_write_vc)'($urandom);
    ibuf_write_port <= $bits(ibuf_write_port)'($urandom);
    ibuf_write_out_vc <= $bits(ibuf_write_out_vc)'($urandom);
    ibuf_write_class <= $bits(ibuf_write_class)'($urandom);
    ibuf_write_data <= 2'($urandom);
    ibuf_bypass_request <= 1'($urandom);
    ibuf_pop_request <= ($urandom % 3) != 0;
    ibuf_pop_list <= (($urandom % 2) != 0) ? ibuf_early_list : $bits(ibuf_pop_list)'($urandom);
    ibuf_early_request <= ($urandom % 2) != 0;
    ibuf_early_list <= $bits(ibuf_early_list)'($urandom);
    ibuf_trunc_request <= ($urandom % 10) == 0;
    ibuf_trunc_vc <= $bits(ibuf_trunc_vc)'($urandom);
    ibuf_track_first <= ($urandom % 8) == 0;
    ibuf_track_second <= ($urandom % 3) == 0;
    front_send_request <= ($urandom % 4) != 0;
    front_send_vc <= $bits(front_send_vc)'($urandom);
    front_send_head <= ($urandom % 3) == 0;
    front_send_tail <= ($urandom % 3) == 0;
    front_send_poison <= ($urandom % 16) == 0;
    front_send_length <= ($urandom % 8 == 0) ? 2'($urandom) : 2'd2;
    front_send_mclass <= ($urandom % 8 == 0) ? 1'($urandom) : 1'b0;
    front_send_class <= $bits(front_send_class)'($urandom);
    front_route_drop <= ($urandom % 6) == 0;
    front_route_reason <= 2'($urandom);
    front_route_port <= $bits(front_route_port)'($urandom);
    front_route_vc <= $bits(front_route_vc)'($urandom);
    front_release_request <= $bits(front_release_request)'($urandom);
    if (!rst_n) begin
      front_allotment <= $bits(front_allotment)'($urandom);
      front_reservation <= $bits(front_reservation)'($urandom);
      front_timeout <= 2'($urandom);
      front_role <= 2'($urandom);
    end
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
    output_queued <= $bits(output_queued)'($urandom);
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
    subswitch_lift <= ($urandom % 8 == 0) ? $bits(subswitch_lift)'($urandom) : '0;
    subswitch_queue_count <= $bits(subswitch_queue_count)'($urandom);
    subswitch_next_valid <= $bits(subswitch_next_valid)'($urandom);
    subswitch_next_head <= $bits(subswitch_next_head)'($urandom);
    subswitch_next_row <= $bits(subswitch_next_row)'($urandom);
    subswitch_next_out_vc <= $bits(subswitch_next_out_vc)'($urandom);
    subswitch_next_class <= $bits(subswitch_next_class)'($urandom);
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

  klv_formal_input_buffer u_input_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_request (ibuf_write_request),
      .write_head    (ibuf_write_head),
      .write_tail    (ibuf_write_tail),
      .write_poison  (ibuf_write_poison),
      .write_vc      (ibuf_write_vc),
      .write_port    (ibuf_write_port),
      .write_out_vc  (ibuf_write_out_vc),
      .write_class   (ibuf_write_class),
      .write_data    (ibuf_write_data),
      .bypass_request(ibuf_bypass_request),
      .pop_request   (ibuf_pop_request),
      .pop_list      (ibuf_pop_list),
      .early_request (ibuf_early_request),
      .early_list    (ibuf_early_list),
      .trunc_request (ibuf_trunc_request),
      .trunc_vc      (ibuf_trunc_vc),
      .track_first   (ibuf_track_first),
      .track_second  (ibuf_track_second)
  );

  klv_formal_input_front u_input_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .send_request      (front_send_request),
      .send_vc           (front_send_vc),
      .send_head         (front_send_head),
      .send_tail         (front_send_tail),
      .send_poison       (front_send_poison),
      .send_length       (front_send_length),
      .send_mclass       (front_send_mclass),
      .send_class        (front_send_class),
      .route_drop        (front_route_drop),
      .route_reason      (front_route_reason),
      .route_port        (front_route_port),
      .route_vc          (front_route_vc),
      .release_request   (front_release_request),
      .config_allotment  (front_allotment),
      .config_reservation(front_reservation),
      .config_timeout    (front_timeout),
      .config_role       (front_role)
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
      .reqcount     (output_reqcount),
      .queued       (output_queued)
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
      .reqcount     (output_reqcount),
      .queued       (output_queued)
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
      .lift          (subswitch_lift),
      .queue_count   (subswitch_queue_count),
      .next_valid    (subswitch_next_valid),
      .next_head     (subswitch_next_head),
      .next_row      (subswitch_next_row),
      .next_out_vc   (subswitch_next_out_vc),
      .next_class    (subswitch_next_class),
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
