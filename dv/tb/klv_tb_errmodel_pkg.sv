// Reference model of the input framing and length checks of one port and VC
package klv_tb_errmodel_pkg;
  import klv_pkg::*;

  typedef struct {
    bit head;
    bit tail;
    bit poison;
    logic [FLIT_W-1:0] data;
  } err_flit_t;

  // Allowed shapes of the error tail of a truncated packet. The marked form
  // reuses the last flit the input still held, the appended form is an extra
  // zero-data flit after everything that had already left.
  typedef enum int {
    TAIL_EITHER,
    TAIL_MARKED,
    TAIL_APPENDED
  } tail_form_e;

  // How a forwarded packet ends
  typedef enum int {
    END_OPEN,
    END_COMPLETE,
    END_POISON_IN,
    END_SHORT,
    END_LONG,
    END_TRUNCATED
  } packet_end_e;

  function automatic err_flit_t make_flit(input bit head, input bit tail, input bit poison,
                                          input logic [FLIT_W-1:0] data);
    err_flit_t flit;
    flit.head   = head;
    flit.tail   = tail;
    flit.poison = poison;
    flit.data   = data;
    return flit;
  endfunction

  function automatic string flit_text(input err_flit_t flit);
    header_t header;
    header = flit_header(flit.data);
    return $sformatf("{h%0d t%0d p%0d data[63:0]=%h len=%0d}", flit.head, flit.tail, flit.poison,
                     flit.data[63:0], header.length);
  endfunction

  // One packet as it must leave the router
  class klv_err_packet;
    err_flit_t flits[$];
    packet_end_e ending;
    reason_e reason;
    tail_form_e form;
    int packet_number;
    int out_port;
    int out_vc;
    bit seen;

    function new(int number);
      packet_number = number;
      ending = END_OPEN;
      reason = REASON_NO_CREDIT;
      form = TAIL_EITHER;
      out_port = -1;
      out_vc = -1;
      seen = 1'b0;
    endfunction

    // Flits as they leave for one allowed form of the error tail
    function void expected_flits(input bit appended, output err_flit_t result[$]);
      result = flits;
      if (ending != END_TRUNCATED) return;
      if (appended) begin
        result.push_back(make_flit(1'b0, 1'b1, 1'b1, '0));
      end else begin
        result[$].tail   = 1'b1;
        result[$].poison = 1'b1;
      end
    endfunction

    function string describe();
      string text;
      text =
          $sformatf("packet %0d, %0d flits, ending %s", packet_number, flits.size(), ending.name());
      if (ending == END_TRUNCATED)
        text = {text, $sformatf(" (%s, %s)", reason.name(), form.name())};
      return text;
    endfunction

    // Empty string on a match, otherwise the first difference
    function string compare(input err_flit_t observed[$]);
      string marked_text;
      string appended_text;

      if (ending == END_TRUNCATED && form == TAIL_EITHER) begin
        marked_text = compare_form(observed, 1'b0);
        if (marked_text == "") return "";
        appended_text = compare_form(observed, 1'b1);
        if (appended_text == "") return "";
        return $sformatf("%s; as marked tail: %s; as appended tail: %s", describe(), marked_text,
                         appended_text);
      end

      marked_text = compare_form(observed, ending == END_TRUNCATED && form == TAIL_APPENDED);
      if (marked_text == "") return "";
      return {describe(), ": ", marked_text};
    endfunction

    function string compare_form(input err_flit_t observed[$], input bit appended);
      err_flit_t want[$];
      expected_flits(appended, want);
      if (observed.size() != want.size()) begin
        return $sformatf("expected %0d flits, seen %0d", want.size(), observed.size());
      end
      foreach (want[i]) begin
        if (observed[i].head !== want[i].head || observed[i].tail !== want[i].tail ||
            observed[i].poison !== want[i].poison || observed[i].data !== want[i].data) begin
          return $sformatf("flit %0d expected %s, seen %s", i, flit_text(want[i]),
                           flit_text(observed[i]));
        end
      end
      return "";
    endfunction
  endclass

  // Input checks of one port and VC, in the order of the reasons table
  class klv_errmodel;
    int port;
    vc_t vc;
    port_role_e role;

    int unsigned reason_count[NUM_REASONS];
    int unsigned flits_received;
    int unsigned packets_received;

    // Packets that must leave, oldest first, and the one still open
    klv_err_packet expected[$];
    klv_err_packet current;

    // Form required of the next truncation, set by a test that controls the drain
    tail_form_e next_form;

    bit open;
    bit discard;
    int position;
    int length;
    int packet_count;

    function new(int port_number, vc_t vc_number, port_role_e port_role);
      port = port_number;
      vc = vc_number;
      role = port_role;
      next_form = TAIL_EITHER;
      clear_counts();
      reset_link_state();
      packet_count = 0;
    endfunction

    function void clear_counts();
      foreach (reason_count[r]) reason_count[r] = 0;
      flits_received   = 0;
      packets_received = 0;
    endfunction

    function void reset_link_state();
      open = 1'b0;
      discard = 1'b0;
      position = 0;
      length = 0;
      current = null;
    endfunction

    function void count(reason_e reason);
      reason_count[reason]++;
    endfunction

    // Arrival level legal for the port role, after clamping
    function bit level_legal();
      int level;
      level = int'(vc_level(vc));
      case (role)
        ROLE_TERMINAL: return level == 0;
        ROLE_GLOBAL: return level == int'(level_clamp(2'd1)) || level == int'(level_clamp(2'd2));
        ROLE_LOCAL: return 1'b1;
        default: return 1'b1;
      endcase
    endfunction

    function void close(packet_end_e ending, reason_e reason);
      current.ending = ending;
      current.reason = reason;
      if (ending == END_TRUNCATED) begin
        current.form = next_form;
        next_form = TAIL_EITHER;
      end
      expected.push_back(current);
      current = null;
      open = 1'b0;
    endfunction

    function void truncate(reason_e reason);
      close(END_TRUNCATED, reason);
      discard = 1'b1;
    endfunction

    // One flit taken while the link is up. route_reason is REASON_NO_CREDIT for
    // a head that routes, otherwise REASON_UNROUTABLE or REASON_ROUTE_ERROR.
    // Returns the packet that the flit opened, if any.
    function klv_err_packet flit(input err_flit_t arrival, input bit has_credit,
                                 input reason_e route_reason);
      header_t header;
      klv_err_packet opened;
      opened = null;

      // Flits received counts every flit taken on the link, dropped or kept
      flits_received++;

      // No credit
      if (!has_credit) begin
        count(REASON_NO_CREDIT);
        if (open) truncate(REASON_NO_CREDIT);

        // We read the drop as starting a discard up to the packet's tail
        discard = !arrival.tail;
        return null;
      end

      // Head in packet
      if (arrival.head && open) begin
        count(REASON_HEAD_IN_PACKET);
        truncate(REASON_HEAD_IN_PACKET);
      end

      // Body or tail outside a packet; every orphan is counted and starts no discard
      if (!arrival.head && !open) begin
        if (discard) begin
          if (arrival.tail) discard = 1'b0;
        end else begin
          count(REASON_ORPHAN_FLIT);
        end
        return null;
      end

      if (arrival.head) begin
        discard = 1'b0;
        header  = flit_header(arrival.data);
        if (head_check(header, route_reason)) begin
          discard = !arrival.tail;
          return null;
        end

        packets_received++;
        open = 1'b1;
        position = 1;
        length = int'(header.length);
        current = new(packet_count++);
        opened = current;
      end else begin
        position++;
      end

      current.flits.push_back(arrival);
      if (arrival.tail) begin
        if (position < length) begin
          count(REASON_SHORT_PACKET);
          current.flits[$].poison = 1'b1;
          close(END_SHORT, REASON_SHORT_PACKET);
        end else if (arrival.poison) begin
          count(REASON_POISON_IN);
          close(END_POISON_IN, REASON_POISON_IN);
        end else begin
          close(END_COMPLETE, REASON_NO_CREDIT);
        end
      end else if (position == length) begin
        count(REASON_LONG_PACKET);
        current.flits[$].tail   = 1'b1;
        current.flits[$].poison = 1'b1;
        close(END_LONG, REASON_LONG_PACKET);
        discard = 1'b1;
      end
      return opened;
    endfunction

    // Head checks, the first failing one counted; 1 when the packet is dropped
    function bit head_check(header_t header, reason_e route_reason);
      if (header.length == 0 || int'(header.length) > MAX_PKT_LEN) begin
        count(REASON_BAD_LENGTH);
        return 1'b1;
      end
      if (role != ROLE_DISABLED && !level_legal()) begin
        count(REASON_BAD_VC);
        return 1'b1;
      end
      if (header.mclass != vc_mclass(vc)) begin
        count(REASON_CLASS_MISMATCH);
        return 1'b1;
      end
      if (role == ROLE_DISABLED) begin
        count(REASON_UNROUTABLE);
        return 1'b1;
      end
      if (route_reason == REASON_UNROUTABLE || route_reason == REASON_ROUTE_ERROR) begin
        count(route_reason);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // No flit for the programmed interval while the partner held a credit
    function void timeout();
      if (!open) return;
      count(REASON_INPUT_TIMEOUT);
      truncate(REASON_INPUT_TIMEOUT);
    endfunction

    // Link down: an open packet is truncated, then the link state restarts
    function void link_down();
      if (open) begin
        count(REASON_LINK_DOWN);
        truncate(REASON_LINK_DOWN);
      end
      reset_link_state();
    endfunction

    function klv_err_packet pop_expected();
      if (expected.size() == 0) return null;
      return expected.pop_front();
    endfunction

    function string counts_text();
      string text;
      text = "";
      foreach (reason_count[r]) begin
        if (reason_count[r] != 0)
          text = {text, $sformatf(" %s=%0d", reason_e'(r), reason_count[r])};
      end
      return text;
    endfunction
  endclass

endpackage
