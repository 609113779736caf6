`include "kntb_test_tail_room.svh"
`include "kntb_test_contain_mark_limits.svh"
`include "kntb_test_walk.svh"
`include "kntb_test_fence_list.svh"
`include "kntb_test_quarantine.svh"
`include "kntb_test_split_cancel.svh"
`include "kntb_test_split_cancel_late.svh"
`include "kntb_test_split_cancel_sweep.svh"
`include "kntb_test_long_tlp.svh"

function automatic kntb_test create_limit_test(string name);
  kntb_test_tail_room_hold tail_room_hold_test;
  kntb_test_tail_cap_three tail_cap_three_test;
  kntb_test_read_throughput_64b_rcb read_throughput_64b_rcb_test;
  kntb_test_contain_mark_split contain_mark_split_test;
  kntb_test_contain_mark_wrap contain_mark_wrap_test;
  kntb_test_contain_mark_refence contain_mark_refence_test;
  kntb_test_purge_walk_full purge_walk_full_test;
  kntb_test_tracker_walk_full tracker_walk_full_test;
  kntb_test_completion_off_boundary completion_off_boundary_test;
  kntb_test_contain_block_fence_trackers contain_block_fence_trackers_test;
  kntb_test_quarantine_answered quarantine_answered_test;
  kntb_test_quarantine_reserve quarantine_reserve_test;
  kntb_test_quarantine_reserve_unanswered quarantine_reserve_unanswered_test;
  kntb_test_split_cancel split_cancel_test;
  kntb_test_split_cancel_late_error split_cancel_late_error_test;
  kntb_test_split_cancel_sweep split_cancel_sweep_test;
  kntb_test_long_write_credits long_write_credits_test;
  case (name)
    "tail_room_hold": begin
      tail_room_hold_test = new();
      return tail_room_hold_test;
    end
    "tail_cap_three": begin
      tail_cap_three_test = new();
      return tail_cap_three_test;
    end
    "read_throughput_64b_rcb": begin
      read_throughput_64b_rcb_test = new();
      return read_throughput_64b_rcb_test;
    end
    "contain_mark_split": begin
      contain_mark_split_test = new();
      return contain_mark_split_test;
    end
    "contain_mark_wrap": begin
      contain_mark_wrap_test = new();
      return contain_mark_wrap_test;
    end
    "contain_mark_refence": begin
      contain_mark_refence_test = new();
      return contain_mark_refence_test;
    end
    "purge_walk_full": begin
      purge_walk_full_test = new();
      return purge_walk_full_test;
    end
    "tracker_walk_full": begin
      tracker_walk_full_test = new();
      return tracker_walk_full_test;
    end
    "completion_off_boundary": begin
      completion_off_boundary_test = new();
      return completion_off_boundary_test;
    end
    "contain_block_fence_trackers": begin
      contain_block_fence_trackers_test = new();
      return contain_block_fence_trackers_test;
    end
    "quarantine_answered": begin
      quarantine_answered_test = new();
      return quarantine_answered_test;
    end
    "quarantine_reserve": begin
      quarantine_reserve_test = new();
      return quarantine_reserve_test;
    end
    "quarantine_reserve_unanswered": begin
      quarantine_reserve_unanswered_test = new();
      return quarantine_reserve_unanswered_test;
    end
    "split_cancel": begin
      split_cancel_test = new();
      return split_cancel_test;
    end
    "split_cancel_late_error": begin
      split_cancel_late_error_test = new();
      return split_cancel_late_error_test;
    end
    "split_cancel_sweep": begin
      split_cancel_sweep_test = new();
      return split_cancel_sweep_test;
    end
    "long_write_credits": begin
      long_write_credits_test = new();
      return long_write_credits_test;
    end
    default: return create_fence_test(name);
  endcase
endfunction
