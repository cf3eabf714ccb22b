// Hotspot traffic: many inputs saturate one output, shares counted at its pins
`ifndef HOTSPOT_HELPERS_SVH
`define HOTSPOT_HELPERS_SVH

localparam int HotspotWindow = 100_000;
localparam int HotspotWarmUp = 3_000;
localparam int HotspotQueued = 2;
localparam int HotspotProgress = 10_000;
localparam real HotspotTolerance = 0.05;

// Traffic set-up
int hs_output = -1;
bit hs_sender[NUM_PORTS];
int hs_vc[NUM_PORTS];
int hs_second_vc[NUM_PORTS];
bit hs_offers[NUM_PORTS][NUM_SCLASSES];
int hs_length[2];
int hs_port_length[NUM_PORTS][2];
bit hs_stop;
string hs_failures[$];

// Counts over the window
bit hs_measure = 1'b0;
longint hs_flits_from[NUM_PORTS];
longint hs_flits_from_class[NUM_PORTS][NUM_SCLASSES];
longint hs_flits_class[NUM_SCLASSES];
longint hs_flits_total;

always @(posedge clk) begin
  int id;
  if (hs_measure && hs_output >= 0 && tx_valid[hs_output]) begin
    id = flit_id(tx_data[hs_output]);
    if (id > 0 && id < next_id) begin
      hs_flits_from[pkt_src[id]]++;
      hs_flits_from_class[pkt_src[id]][int'(pkt_header[id][48:47])]++;
      hs_flits_class[int'(pkt_header[id][48:47])]++;
    end
    hs_flits_total++;
  end
end

// Class weights; the link partners take them from the register mirror
task automatic hs_class_weights(input int weight[NUM_SCLASSES]);
  logic [31:0] data;
  for (int c = 0; c < NUM_SCLASSES; c++) data[8*c+:8] = 8'(weight[c]);
  reg_write(REG_CLASS_WEIGHT, data);
endtask

// Every port but the output sends on VC 0 in class 0. A sender may be given a second VC,
// and lengths of its own in place of hs_length (0 keeps hs_length).
function automatic void hs_setup(input int output_port);
  hs_output = output_port;
  hs_length[0] = 8;
  hs_length[1] = 8;
  for (int p = 0; p < NUM_PORTS; p++) begin
    hs_sender[p] = p != output_port;
    hs_vc[p] = 0;
    hs_second_vc[p] = -1;
    hs_port_length[p] = '{0, 0};
    for (int c = 0; c < NUM_SCLASSES; c++) hs_offers[p][c] = c == 0;
  end
endfunction

function automatic int hs_senders();
  int count;
  count = 0;
  for (int p = 0; p < NUM_PORTS; p++) count += int'(hs_sender[p]);
  return count;
endfunction

// One packet from a sender to the hotspot
task automatic hs_queue_one(input int port, input int vc, input int sclass);
  logic [HEADER_W-1:0] header;
  int pick;
  int length;
  int id;
  pick = rand_range(0, 1);
  length = (hs_port_length[port][pick] != 0) ? hs_port_length[port][pick] : hs_length[pick];
  header = hdr_make(terminal_address(hs_output), terminal_address(port), length, vc / NUM_LEVELS,
                    sclass);
  id = pkt_create(port, vc, header);
  if (pkt_exp_kind[id] != EXP_DELIVER || pkt_exp_port[id] != hs_output) begin
    tb_fail($sformatf("model does not deliver %s to the hotspot", pkt_text(id)));
  end
  sb_queue_packet(id);
endtask

// Keeps each offered partner queue a few packets deep, topped up every period cycles
task automatic hs_refill(input int period);
  int vc;
  while (!hs_stop) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!hs_sender[p]) continue;
      for (int c = 0; c < NUM_SCLASSES; c++) begin
        if (!hs_offers[p][c]) continue;
        for (int k = 0; k < 2; k++) begin
          vc = (k == 0) ? hs_vc[p] : hs_second_vc[p];
          if (vc < 0) continue;
          while (queue_wr[p][vc][c] - queue_rd[p][vc][c] < HotspotQueued) begin
            hs_queue_one(p, vc, c);
          end
        end
      end
    end
    tb_wait(period);
  end
endtask

// Warm up, count for the window, then let everything drain
task automatic hs_run(input string name, input int window = HotspotWindow,
                      input int warm_up = HotspotWarmUp, input int refill_period = 8);
  hs_stop = 1'b0;
  hs_flits_total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    hs_flits_from[p] = 0;
    for (int c = 0; c < NUM_SCLASSES; c++) hs_flits_from_class[p][c] = 0;
  end
  for (int c = 0; c < NUM_SCLASSES; c++) hs_flits_class[c] = 0;
  fork
    hs_refill(refill_period);
  join_none
  tb_wait(warm_up);
  hs_measure = 1'b1;

  // A line every 10,000 cycles shows the pace of a long run in its log
  for (int done = 0; done < window; done += HotspotProgress) begin
    tb_wait((window - done < HotspotProgress) ? window - done : HotspotProgress);
    $display("%s: window cycle %0d of %0d, %0d flits out", name,
             (window - done < HotspotProgress) ? window : done + HotspotProgress, window,
             hs_flits_total);
  end
  hs_measure = 1'b0;
  hs_stop = 1'b1;

  // The packets the partners have not started are taken back. They would take many
  // thousand cycles to leave through the one output and are not part of the figures.
  for (int p = 0; p < NUM_PORTS; p++) sb_withdraw_queued(p);
  $display("%s: output %0d moved %0d flits in %0d cycles (%0.4f per cycle) from %0d inputs",
           name, hs_output, hs_flits_total, window, real'(hs_flits_total) / real'(window),
           hs_senders());
  tb_drain();
endtask

// Each sender's share of the output against an equal share
function automatic void hs_check_inputs(input string name);
  real ratio;
  real low;
  real high;
  int low_port;
  int high_port;
  int senders;
  string line;
  senders = hs_senders();
  low = 1.0e9;
  high = 0.0;
  low_port = -1;
  high_port = -1;
  for (int row = 0; row < TILE_ROWS; row++) begin
    line = $sformatf("%s: row %0d shares x %0d:", name, row, senders);
    for (int col = 0; col < TILE_COLS; col++) begin
      int p;
      p = row * TILE_COLS + col;
      if (!hs_sender[p]) begin
        line = {line, "     -"};
        continue;
      end
      ratio = real'(hs_flits_from[p]) * real'(senders) / real'(hs_flits_total);
      line = {line, $sformatf(" %5.3f", ratio)};
      if (ratio < low) begin
        low = ratio;
        low_port = p;
      end
      if (ratio > high) begin
        high = ratio;
        high_port = p;
      end
    end
    $display("%s", line);
  end
  tb_figure({name, "_min_input_share"}, low, ">=", 1.0 - HotspotTolerance);
  tb_figure({name, "_max_input_share"}, high, "<=", 1.0 + HotspotTolerance);
  if (hs_flits_total == 0) begin
    hs_failures.push_back($sformatf("%s: nothing reached output %0d", name, hs_output));
  end else if (low < 1.0 - HotspotTolerance || high > 1.0 + HotspotTolerance) begin
    hs_failures.push_back($sformatf("%s: input %0d has %0.3f and input %0d %0.3f of an equal share",
                                    name, low_port, low, high_port, high));
  end
endfunction

// Each class's share of the output against its share of the weights
function automatic void hs_check_classes(input string name, input int weight[NUM_SCLASSES]);
  real ratio;
  real low;
  real high;
  int weight_sum;
  string line;
  weight_sum = 0;
  for (int c = 0; c < NUM_SCLASSES; c++) weight_sum += weight[c];
  low = 1.0e9;
  high = 0.0;
  line = $sformatf("%s: class shares", name);
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    ratio = real'(hs_flits_class[c]) * real'(weight_sum) /
            (real'(weight[c]) * real'(hs_flits_total));
    line = {line, $sformatf(" %0d: %0.4f (weight %0.4f)", c,
                            real'(hs_flits_class[c]) / real'(hs_flits_total),
                            real'(weight[c]) / real'(weight_sum))};
    if (ratio < low) low = ratio;
    if (ratio > high) high = ratio;
  end
  $display("%s", line);

  // Inputs of one class share it equally; shown, not checked
  for (int c = 0; c < NUM_SCLASSES; c++) begin
    int members;
    real member_low;
    real member_high;
    members = 0;
    for (int p = 0; p < NUM_PORTS; p++) members += int'(hs_sender[p] && hs_offers[p][c]);
    member_low = 1.0e9;
    member_high = 0.0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!hs_sender[p] || !hs_offers[p][c] || hs_flits_class[c] == 0) continue;
      ratio = real'(hs_flits_from[p]) * real'(members) / real'(hs_flits_class[c]);
      if (ratio < member_low) member_low = ratio;
      if (ratio > member_high) member_high = ratio;
    end
    if (members != 0 && members < hs_senders()) begin
      $display("%s: class %0d, %0d inputs, each %0.3f to %0.3f of an equal share", name, c,
               members, member_low, member_high);
    end
  end
  tb_figure({name, "_min_class_share_per_weight"}, low, ">=", 1.0 - HotspotTolerance);
  tb_figure({name, "_max_class_share_per_weight"}, high, "<=", 1.0 + HotspotTolerance);
  if (hs_flits_total == 0 || low < 1.0 - HotspotTolerance || high > 1.0 + HotspotTolerance) begin
    hs_failures.push_back($sformatf("%s: class shares %0.3f to %0.3f of their weights", name, low,
                                    high));
  end
endfunction

// Each sender's share of every class it sends against an equal share among the senders of
// that class
function automatic void hs_check_within_classes(input string name);
  int members[NUM_SCLASSES];
  real ratio;
  real low;
  real high;
  int low_port;
  int low_class;
  int high_port;
  int high_class;
  string line;

  for (int c = 0; c < NUM_SCLASSES; c++) begin
    members[c] = 0;
    for (int p = 0; p < NUM_PORTS; p++) members[c] += int'(hs_sender[p] && hs_offers[p][c]);
  end

  low = 1.0e9;
  high = 0.0;
  low_port = -1;
  low_class = -1;
  high_port = -1;
  high_class = -1;
  for (int row = 0; row < TILE_ROWS; row++) begin
    line = $sformatf("%s: row %0d, input/class and share of an equal share in the class:", name,
                     row);
    for (int col = 0; col < TILE_COLS; col++) begin
      int p;
      p = row * TILE_COLS + col;
      if (!hs_sender[p]) continue;
      for (int c = 0; c < NUM_SCLASSES; c++) begin
        if (!hs_offers[p][c]) continue;
        ratio = (hs_flits_class[c] == 0) ? 0.0 :
                real'(hs_flits_from_class[p][c]) * real'(members[c]) / real'(hs_flits_class[c]);
        line = {line, $sformatf(" %0d/%0d %0.3f", p, c, ratio)};
        if (ratio < low) begin
          low = ratio;
          low_port = p;
          low_class = c;
        end
        if (ratio > high) begin
          high = ratio;
          high_port = p;
          high_class = c;
        end
      end
    end
    $display("%s", line);
  end

  for (int c = 0; c < NUM_SCLASSES; c++) begin
    real member_low;
    real member_high;
    if (members[c] == 0) continue;
    member_low = 1.0e9;
    member_high = 0.0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!hs_sender[p] || !hs_offers[p][c]) continue;
      ratio = (hs_flits_class[c] == 0) ? 0.0 :
              real'(hs_flits_from_class[p][c]) * real'(members[c]) / real'(hs_flits_class[c]);
      if (ratio < member_low) member_low = ratio;
      if (ratio > member_high) member_high = ratio;
    end
    $display("%s: class %0d, %0d inputs, %0d flits, each %0.3f to %0.3f of an equal share", name,
             c, members[c], hs_flits_class[c], member_low, member_high);
  end

  tb_figure({name, "_min_share_in_class"}, low, ">=", 1.0 - HotspotTolerance);
  tb_figure({name, "_max_share_in_class"}, high, "<=", 1.0 + HotspotTolerance);
  if (hs_flits_total == 0 || low < 1.0 - HotspotTolerance || high > 1.0 + HotspotTolerance) begin
    hs_failures.push_back($sformatf(
        "%s: input %0d has %0.3f of an equal share in class %0d and input %0d %0.3f in class %0d",
        name, low_port, low, low_class, high_port, high, high_class));
  end
endfunction

// Longest head wait from the input-queue front, as the age probe took it since
// age_wait_start, against the threshold plus 64 cycles. Returns the miss, or "" when the
// bound holds.
function automatic string age_wait_verdict(input string name, input int threshold);
  $display("%s: %0d heads, wait from the input-queue front %0.1f cycles on average, %0d at most (%s)",
           name, age_wait_heads,
           (age_wait_heads == 0) ? 0.0 : real'(age_wait_sum) / real'(age_wait_heads),
           age_wait_max, (age_wait_max_id == 0) ? "none" : pkt_text(age_wait_max_id));
  $display("%s: %0d heads waited %0d cycles or longer", name, age_wait_reached, threshold);
  tb_figure({name, "_longest_wait_from_front"}, real'(age_wait_max), "<=", real'(threshold + 64));
  if (age_wait_heads == 0) return $sformatf("%s: the age probe measured no head", name);
  if (age_wait_max > threshold + 64) begin
    return $sformatf("%s: a head waited %0d cycles from its input-queue front, threshold %0d",
                     name, age_wait_max, threshold);
  end
  return "";
endfunction

// Waits of one phase; the probe stops measuring until the next age_wait_start
function automatic void hs_check_waits(input string name, input int threshold);
  string miss;
  miss = age_wait_verdict(name, threshold);
  age_wait_on = 1'b0;
  if (miss != "") hs_failures.push_back(miss);
endfunction

// Every phase has printed its figures; now the test fails on any miss
task automatic hs_finish();
  foreach (hs_failures[i]) $display("%s", hs_failures[i]);
  if (hs_failures.size() != 0) tb_fail(hs_failures[0]);
endtask

`endif
