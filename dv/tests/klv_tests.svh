// Test registry of klv_tb_top

`include "test_all_pairs.svh"
`include "test_latency.svh"
`include "test_uniform_random.svh"
`include "test_random_lengths_backpressure.svh"
`include "test_two_flit_allotments.svh"
`include "test_routing.svh"
`include "test_framing_errors.svh"
`include "test_global_reset.svh"
`include "test_dr2_owner_streams.svh"
`include "test_dr6_flows_stay.svh"
`include "test_dr9_reservation_full.svh"
`include "test_dr10_partner_stops.svh"
`include "test_dr11_back_to_back.svh"
`include "test_dr13_latency.svh"
`include "test_partner_ready.svh"
`include "test_allotment_sum.svh"
`include "test_link_dead_three_waiting.svh"
`include "test_link_cut_ordered.svh"
`include "test_port_reset.svh"
`include "test_link_counts.svh"
`include "test_table_swap_inflight.svh"
`include "test_counters.svh"
`include "adaptive_helpers.svh"
`include "test_adaptive_target.svh"
`include "test_adaptive_progressive.svh"
`include "test_dr3_terminal_hotspot.svh"
`include "test_dr5_estimate_rises.svh"
`include "test_dr6_adaptive.svh"
`include "test_adaptive_staleness.svh"
`include "test_adaptive_latency.svh"
`include "test_adaptive_random.svh"
`include "test_reset_from_time_zero.svh"
`include "test_hotspot_fair.svh"
`include "test_hotspot_classes.svh"
`include "test_hotspot_rows.svh"
`include "test_hotspot_age_default.svh"
`include "test_hotspot_age_min.svh"
`include "test_age_two_points.svh"
`include "test_age_slow_owner.svh"
`include "test_drain_adaptive.svh"
`include "test_dr14_dead_in_column.svh"
`include "test_dr15_vc_past_stalled.svh"
`include "test_dr17_one_flow.svh"
`include "test_adaptive_target_groups.svh"
`include "test_stalled_output.svh"
`include "test_column_queue_stall.svh"
`include "test_escalation_scope.svh"
`include "test_port_words.svh"
`include "test_hotspot_shares.svh"
`include "test_dr23_stamp_wrap.svh"
`include "test_output_shares.svh"
`include "test_vtime_shares.svh"
`include "test_split_class_shares.svh"
`include "test_link_dead_write.svh"
`include "test_route_reg_timing.svh"

// Each test runs from its own process, which keeps the generated code of one test apart
// from the others and lets the C++ build run in parallel
`define KLV_TEST(name) \
  initial begin \
    wait (tb_test_start); \
    if (test_name == `"name`") begin \
      tb_test_found = 1'b1; \
      test_``name(); \
      tb_test_finished = 1'b1; \
    end \
  end

`KLV_TEST(all_pairs)
`KLV_TEST(latency)
`KLV_TEST(uniform_random)
`KLV_TEST(random_lengths_backpressure)
`KLV_TEST(two_flit_allotments)
`KLV_TEST(routing)
`KLV_TEST(framing_errors)
`KLV_TEST(global_reset)
`KLV_TEST(dr2_owner_streams)
`KLV_TEST(dr6_flows_stay)
`KLV_TEST(dr9_reservation_full)
`KLV_TEST(dr10_partner_stops)
`KLV_TEST(dr11_back_to_back)
`KLV_TEST(dr13_latency)
`KLV_TEST(partner_ready)
`KLV_TEST(allotment_sum)
`KLV_TEST(link_dead_three_waiting)
`KLV_TEST(link_cut_ordered)
`KLV_TEST(port_reset_terminal)
`KLV_TEST(port_reset_local)
`KLV_TEST(port_reset_global)
`KLV_TEST(port_reset_rowbuf)
`KLV_TEST(link_death_counts)
`KLV_TEST(link_reset_counts)
`KLV_TEST(table_swap_inflight)
`KLV_TEST(counters_random)
`KLV_TEST(counters_same_cycle)
`KLV_TEST(adaptive_target)
`KLV_TEST(adaptive_progressive)
`KLV_TEST(dr3_terminal_hotspot)
`KLV_TEST(dr5_estimate_rises)
`KLV_TEST(dr6_adaptive)
`KLV_TEST(adaptive_staleness)
`KLV_TEST(adaptive_latency)
`KLV_TEST(adaptive_random)
`KLV_TEST(reset_from_time_zero)
`KLV_TEST(hotspot_fair)
`KLV_TEST(hotspot_classes)
`KLV_TEST(hotspot_classes_split)
`KLV_TEST(hotspot_rows)
`KLV_TEST(hotspot_age_default)
`KLV_TEST(hotspot_age_min)
`KLV_TEST(age_two_points)
`KLV_TEST(age_slow_owner)
`KLV_TEST(drain_adaptive)
`KLV_TEST(dr14_dead_in_column)
`KLV_TEST(dr15_vc_past_stalled)
`KLV_TEST(dr17_one_flow)
`KLV_TEST(adaptive_target_4groups)
`KLV_TEST(stalled_output)
`KLV_TEST(column_queue_stall)
`KLV_TEST(escalation_row_front)
`KLV_TEST(escalation_row_slots)
`KLV_TEST(port_words)
`KLV_TEST(hotspot_row_sizes)
`KLV_TEST(hotspot_mixed_lengths)
`KLV_TEST(hotspot_long_row)
`KLV_TEST(hotspot_two_vcs)
`KLV_TEST(hotspot_one_flit)
`KLV_TEST(dr15_slow_owner)
`KLV_TEST(dr15_stalled_column)
`KLV_TEST(dr15_slow_column)
`KLV_TEST(dr23_stamp_wrap)
`KLV_TEST(share_class_pair)
`KLV_TEST(share_class_per_input)
`KLV_TEST(share_lone_row)
`KLV_TEST(share_mixed_column_c_row_first)
`KLV_TEST(share_mixed_column_b_row_first)
`KLV_TEST(share_mixed_column_shared_row)
`KLV_TEST(share_vtime_lengths)
`KLV_TEST(share_vtime_rows)
`KLV_TEST(share_vtime_two_vcs)
`KLV_TEST(share_vtime_classes)
`KLV_TEST(share_split_classes_two_rows)
`KLV_TEST(share_split_classes_three_rows)
`KLV_TEST(hotspot_class_per_input)
`KLV_TEST(link_dead_write_sweep)
`KLV_TEST(link_dead_write_live)
`KLV_TEST(route_reg_router_id)
`KLV_TEST(route_reg_field_widths)
`KLV_TEST(route_reg_group_count)
`KLV_TEST(route_reg_port_valid)
`KLV_TEST(route_reg_port_role)
`KLV_TEST(route_reg_adaptive)
