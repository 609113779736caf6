package kntb_test_pkg;
  import kntb_pkg::*;
  import kntb_tb_pkg::*;

  `include "kntb_test.svh"
  `include "kntb_test_smoke.svh"
  `include "kntb_test_random_traffic.svh"
  `include "kntb_test_two_start_beats.svh"
  `include "kntb_test_segment_rewrite.svh"
  `include "kntb_test_bar0_flood.svh"
  `include "kntb_test_errors.svh"
  `include "kntb_test_ordering_wrap.svh"
  `include "kntb_test_backpressure.svh"
  `include "kntb_test_global_reset.svh"
  `include "kntb_test_zero_length_read.svh"
  `include "kntb_test_fair_share.svh"
  `include "kntb_test_read_throughput.svh"
  `include "kntb_test_containment.svh"
  `include "kntb_test_stall.svh"
  `include "kntb_test_split_read.svh"
  `include "kntb_test_doorbell_msix.svh"
  `include "kntb_test_contain_event.svh"
  `include "kntb_test_read_sizes.svh"
  `include "kntb_test_contain_list.svh"
  `include "kntb_test_regs_list.svh"
  `include "kntb_test_split_list.svh"
  `include "kntb_test_path_list.svh"
  `include "kntb_test_cover_list.svh"
  `include "kntb_test_limit_list.svh"

  function automatic kntb_test create_test(string name);
    kntb_test_smoke smoke_test;
    kntb_test_random_traffic random_traffic_test;
    kntb_test_two_start_beats two_start_beats_test;
    kntb_test_segment_rewrite segment_rewrite_test;
    kntb_test_bar0_flood bar0_flood_test;
    kntb_test_errors errors_test;
    kntb_test_ordering_wrap ordering_wrap_test;
    kntb_test_backpressure backpressure_test;
    kntb_test_global_reset global_reset_test;
    kntb_test_zero_length_read zero_length_read_test;
    kntb_test_fair_share fair_share_test;
    kntb_test_read_throughput read_throughput_test;
    kntb_test_read_throughput_64b read_throughput_64b_test;
    kntb_test_stall_isolation stall_isolation_test;
    kntb_test_stall_isolation_np stall_isolation_np_test;
    kntb_test_stall_split_read stall_split_read_test;
    kntb_test_reset_containment reset_containment_test;
    kntb_test_containment_split_read containment_split_read_test;
    kntb_test_containment_stale_completion containment_stale_completion_test;
    kntb_test_split_read_park split_read_park_test;
    kntb_test_split_read_error split_read_error_test;
    kntb_test_timeout_middle timeout_middle_test;
    kntb_test_completion_rcb completion_rcb_test;
    kntb_test_late_completion late_completion_test;
    kntb_test_doorbell_msix doorbell_msix_test;
    kntb_test_stall_isolation_cpl stall_isolation_cpl_test;
    kntb_test_contain_link_down contain_link_down_test;
    kntb_test_contain_hot_reset contain_hot_reset_test;
    kntb_test_contain_flr contain_flr_test;
    kntb_test_contain_overlap contain_overlap_test;
    kntb_test_contain_stale_register contain_stale_register_test;
    kntb_test_contain_stale_msix contain_stale_msix_test;
    kntb_test_contain_write_in_flight contain_write_in_flight_test;
    kntb_test_stall_isolation_trickle stall_isolation_trickle_test;
    kntb_test_stall_slow_host stall_slow_host_test;
    kntb_test_contain_blocked_event contain_blocked_event_test;
    kntb_test_contain_late_completion contain_late_completion_test;
    kntb_test_read_sizes read_sizes_test;
    kntb_test_completion_4k completion_4k_test;
    kntb_test_read_throughput_split read_throughput_split_test;
    kntb_test_random_config random_config_test;
    kntb_test_doorbell_race doorbell_race_test;
    kntb_test_msix_mask msix_mask_test;
    kntb_test_message_race message_race_test;
    kntb_test_scratchpad scratchpad_test;
    kntb_test_aperture_rewrite aperture_rewrite_test;
    kntb_test_pair_counters pair_counters_test;
    case (name)
      "smoke": begin
        smoke_test = new();
        return smoke_test;
      end
      "random_traffic": begin
        random_traffic_test = new();
        return random_traffic_test;
      end
      "two_start_beats": begin
        two_start_beats_test = new();
        return two_start_beats_test;
      end
      "segment_rewrite": begin
        segment_rewrite_test = new();
        return segment_rewrite_test;
      end
      "bar0_flood": begin
        bar0_flood_test = new();
        return bar0_flood_test;
      end
      "errors": begin
        errors_test = new();
        return errors_test;
      end
      "ordering_wrap": begin
        ordering_wrap_test = new();
        return ordering_wrap_test;
      end
      "backpressure": begin
        backpressure_test = new();
        return backpressure_test;
      end
      "global_reset": begin
        global_reset_test = new();
        return global_reset_test;
      end
      "zero_length_read": begin
        zero_length_read_test = new();
        return zero_length_read_test;
      end
      "fair_share": begin
        fair_share_test = new();
        return fair_share_test;
      end
      "read_throughput": begin
        read_throughput_test = new();
        return read_throughput_test;
      end
      "read_throughput_64b": begin
        read_throughput_64b_test = new();
        return read_throughput_64b_test;
      end
      "stall_isolation": begin
        stall_isolation_test = new();
        return stall_isolation_test;
      end
      "stall_isolation_np": begin
        stall_isolation_np_test = new();
        return stall_isolation_np_test;
      end
      "stall_split_read": begin
        stall_split_read_test = new();
        return stall_split_read_test;
      end
      "reset_containment": begin
        reset_containment_test = new();
        return reset_containment_test;
      end
      "containment_split_read": begin
        containment_split_read_test = new();
        return containment_split_read_test;
      end
      "containment_stale_completion": begin
        containment_stale_completion_test = new();
        return containment_stale_completion_test;
      end
      "split_read_park": begin
        split_read_park_test = new();
        return split_read_park_test;
      end
      "split_read_error": begin
        split_read_error_test = new();
        return split_read_error_test;
      end
      "timeout_middle": begin
        timeout_middle_test = new();
        return timeout_middle_test;
      end
      "completion_rcb": begin
        completion_rcb_test = new();
        return completion_rcb_test;
      end
      "late_completion": begin
        late_completion_test = new();
        return late_completion_test;
      end
      "doorbell_msix": begin
        doorbell_msix_test = new();
        return doorbell_msix_test;
      end
      "stall_isolation_cpl": begin
        stall_isolation_cpl_test = new();
        return stall_isolation_cpl_test;
      end
      "contain_link_down": begin
        contain_link_down_test = new();
        return contain_link_down_test;
      end
      "contain_hot_reset": begin
        contain_hot_reset_test = new();
        return contain_hot_reset_test;
      end
      "contain_flr": begin
        contain_flr_test = new();
        return contain_flr_test;
      end
      "contain_overlap": begin
        contain_overlap_test = new();
        return contain_overlap_test;
      end
      "contain_stale_register": begin
        contain_stale_register_test = new();
        return contain_stale_register_test;
      end
      "contain_stale_msix": begin
        contain_stale_msix_test = new();
        return contain_stale_msix_test;
      end
      "contain_write_in_flight": begin
        contain_write_in_flight_test = new();
        return contain_write_in_flight_test;
      end
      "stall_isolation_trickle": begin
        stall_isolation_trickle_test = new();
        return stall_isolation_trickle_test;
      end
      "stall_slow_host": begin
        stall_slow_host_test = new();
        return stall_slow_host_test;
      end
      "contain_blocked_event": begin
        contain_blocked_event_test = new();
        return contain_blocked_event_test;
      end
      "contain_late_completion": begin
        contain_late_completion_test = new();
        return contain_late_completion_test;
      end
      "read_sizes": begin
        read_sizes_test = new();
        return read_sizes_test;
      end
      "completion_4k": begin
        completion_4k_test = new();
        return completion_4k_test;
      end
      "read_throughput_split": begin
        read_throughput_split_test = new();
        return read_throughput_split_test;
      end
      "random_config": begin
        random_config_test = new();
        return random_config_test;
      end
      "doorbell_race": begin
        doorbell_race_test = new();
        return doorbell_race_test;
      end
      "msix_mask": begin
        msix_mask_test = new();
        return msix_mask_test;
      end
      "message_race": begin
        message_race_test = new();
        return message_race_test;
      end
      "scratchpad": begin
        scratchpad_test = new();
        return scratchpad_test;
      end
      "aperture_rewrite": begin
        aperture_rewrite_test = new();
        return aperture_rewrite_test;
      end
      "pair_counters": begin
        pair_counters_test = new();
        return pair_counters_test;
      end
      default: return create_path_test(name);
    endcase
  endfunction
endpackage
