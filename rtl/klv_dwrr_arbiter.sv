// Deficit-counter weighted round-robin arbiter over service classes
//
// Each requester belongs to a class whose deficit in flits is kept by
// klv_deficit_counters. Urgent requesters go first, then requesters whose
// class deficit is positive, then the rest, with one round-robin pointer
// across all of them, so a class with no deficit left still gets an idle
// slot and the arbiter never wastes a cycle.
module klv_dwrr_arbiter #(
    parameter  int N           = 4,
    parameter  int NUM_CLASSES = 4,
    parameter  int WEIGHT_W    = 8,
    parameter  int DEFICIT_W   = WEIGHT_W + 2,
    localparam int CLASS_W     = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int INDEX_W     = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [          N-1:0]               req,
    input  logic [          N-1:0][ CLASS_W-1:0] req_class,
    input  logic [          N-1:0]               urgent,
    input  logic [NUM_CLASSES-1:0]               class_waiting,
    input  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight,
    input  logic                                 charge_valid,
    input  logic [    CLASS_W-1:0]               charge_class,
    input  logic                                 advance,
    output logic [          N-1:0]               grant,
    output logic                                 grant_valid,
    output logic [    INDEX_W-1:0]               grant_index
);

  logic [NUM_CLASSES-1:0]      class_positive;
  logic [NUM_CLASSES-1:0]      class_active;
  logic [          N-1:0][1:0] standing;

  // A class that requests is active whether its requester is a head or the
  // body of a packet under way, so that a body which lost a cycle is still
  // refilled and cannot be passed over for as long as other classes request
  always_comb begin
    class_active = class_waiting;
    for (int i = 0; i < N; i++) begin
      if (req[i]) begin
        class_active[req_class[i]] = 1'b1;
      end
    end
  end

  klv_deficit_counters #(
      .NUM_CLASSES(NUM_CLASSES),
      .WEIGHT_W   (WEIGHT_W),
      .DEFICIT_W  (DEFICIT_W)
  ) u_deficit (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_waiting (class_active),
      .weight        (weight),
      .charge_valid  (charge_valid),
      .charge_class  (charge_class),
      .class_positive(class_positive)
  );

  for (genvar i = 0; i < N; i++) begin : g_standing
    assign standing[i] = {urgent[i], class_positive[req_class[i]]};
  end

  klv_prio_arbiter #(
      .N        (N),
      .NUM_PRIOS(4)
  ) u_prio (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .prio       (standing),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

endmodule
