`include "kntb_test_tracker_faults.svh"
`include "kntb_test_contain_faults.svh"
`include "kntb_test_contain_races.svh"
`include "kntb_test_fence_order.svh"
`include "kntb_test_block_reads.svh"
`include "kntb_test_fence_cuts.svh"
`include "kntb_test_block_silent.svh"
`include "kntb_test_walk_answers.svh"
`include "kntb_test_block_ca_order.svh"
`include "kntb_test_fence_worst.svh"
`include "kntb_test_block_slow.svh"
`include "kntb_test_block_tag_reuse.svh"
`include "kntb_test_contain_flr_sending.svh"
`include "kntb_test_tx_credit_link_reset.svh"
`include "kntb_test_stats_stop_removed.svh"
`include "kntb_test_standin_msix.svh"
`include "kntb_test_walk_release.svh"
`include "kntb_test_block_fence.svh"
`include "kntb_test_contain_withheld.svh"
`include "kntb_test_contain_trickle.svh"
`include "kntb_test_withheld_timeout.svh"

function automatic kntb_test create_fault_test(string name);
  kntb_test_tracker_retained_reservation tracker_retained_reservation_test;
  kntb_test_tracker_read_end_collision tracker_read_end_collision_test;
  kntb_test_contain_mark_shared_first contain_mark_shared_first_test;
  kntb_test_contain_late_link_release contain_late_link_release_test;
  kntb_test_contain_late_answer_fenced contain_late_answer_fenced_test;
  kntb_test_contain_release_hold_bound contain_release_hold_bound_test;
  kntb_test_contain_tail_partial_free contain_tail_partial_free_test;
  kntb_test_contain_mark_entry_alias contain_mark_entry_alias_test;
  kntb_test_contain_late_link_sweep contain_late_link_sweep_test;
  kntb_test_contain_late_answer_sweep contain_late_answer_sweep_test;
  kntb_test_contain_tail_partial_sweep contain_tail_partial_sweep_test;
  kntb_test_contain_tail_discard contain_tail_discard_test;
  kntb_test_fence_write_completion fence_write_completion_test;
  kntb_test_block_read_answer block_read_answer_test;
  kntb_test_block_own_reads block_own_reads_test;
  kntb_test_fence_cut_credits fence_cut_credits_test;
  kntb_test_fence_held_error fence_held_error_test;
  kntb_test_fence_flag_release fence_flag_release_test;
  kntb_test_fence_flag_lone_write fence_flag_lone_write_test;
  kntb_test_block_issue_answers block_issue_answers_test;
  kntb_test_fence_cpl_in_ingress fence_cpl_in_ingress_test;
  kntb_test_block_silent_reads block_silent_reads_test;
  kntb_test_block_stale_msix block_stale_msix_test;
  kntb_test_contain_walk_pieces contain_walk_pieces_test;
  kntb_test_block_walk_abort_release block_walk_abort_release_test;
  kntb_test_block_ca_order block_ca_order_test;
  kntb_test_contain_ca_order contain_ca_order_test;
  kntb_test_tracker_fence_worst tracker_fence_worst_test;
  kntb_test_tracker_fence_backlog tracker_fence_backlog_test;
  kntb_test_block_slow_alternating block_slow_alternating_test;
  kntb_test_block_release_tag_reuse block_release_tag_reuse_test;
  kntb_test_contain_flr_sending contain_flr_sending_test;
  kntb_test_tx_credit_link_reset tx_credit_link_reset_test;
  kntb_test_stats_stop_removed stats_stop_removed_test;
  kntb_test_contain_standin_msix contain_standin_msix_test;
  kntb_test_contain_standin_msix_link contain_standin_msix_link_test;
  kntb_test_contain_standin_msix_hot contain_standin_msix_hot_test;
  kntb_test_contain_walk_release contain_walk_release_test;
  kntb_test_contain_walk_release_other contain_walk_release_other_test;
  kntb_test_contain_block_then_fence contain_block_then_fence_test;
  kntb_test_contain_withheld_cas contain_withheld_cas_test;
  kntb_test_contain_withheld_cas_hot contain_withheld_cas_hot_test;
  kntb_test_contain_withheld_cas_flr contain_withheld_cas_flr_test;
  kntb_test_contain_withheld_cas_threshold contain_withheld_cas_threshold_test;
  kntb_test_contain_trickle_cas contain_trickle_cas_test;
  kntb_test_contain_trickle_cas_flr contain_trickle_cas_flr_test;
  kntb_test_withheld_timeout_cas withheld_timeout_cas_test;
  case (name)
    "tracker_retained_reservation": begin
      tracker_retained_reservation_test = new();
      return tracker_retained_reservation_test;
    end
    "tracker_read_end_collision": begin
      tracker_read_end_collision_test = new();
      return tracker_read_end_collision_test;
    end
    "contain_mark_shared_first": begin
      contain_mark_shared_first_test = new();
      return contain_mark_shared_first_test;
    end
    "contain_late_link_release": begin
      contain_late_link_release_test = new();
      return contain_late_link_release_test;
    end
    "contain_late_answer_fenced": begin
      contain_late_answer_fenced_test = new();
      return contain_late_answer_fenced_test;
    end
    "contain_release_hold_bound": begin
      contain_release_hold_bound_test = new();
      return contain_release_hold_bound_test;
    end
    "contain_tail_partial_free": begin
      contain_tail_partial_free_test = new();
      return contain_tail_partial_free_test;
    end
    "contain_mark_entry_alias": begin
      contain_mark_entry_alias_test = new();
      return contain_mark_entry_alias_test;
    end
    "contain_late_link_sweep": begin
      contain_late_link_sweep_test = new();
      return contain_late_link_sweep_test;
    end
    "contain_late_answer_sweep": begin
      contain_late_answer_sweep_test = new();
      return contain_late_answer_sweep_test;
    end
    "contain_tail_partial_sweep": begin
      contain_tail_partial_sweep_test = new();
      return contain_tail_partial_sweep_test;
    end
    "contain_tail_discard": begin
      contain_tail_discard_test = new();
      return contain_tail_discard_test;
    end
    "fence_write_completion": begin
      fence_write_completion_test = new();
      return fence_write_completion_test;
    end
    "block_read_answer": begin
      block_read_answer_test = new();
      return block_read_answer_test;
    end
    "block_own_reads": begin
      block_own_reads_test = new();
      return block_own_reads_test;
    end
    "fence_cut_credits": begin
      fence_cut_credits_test = new();
      return fence_cut_credits_test;
    end
    "fence_held_error": begin
      fence_held_error_test = new();
      return fence_held_error_test;
    end
    "fence_flag_release": begin
      fence_flag_release_test = new();
      return fence_flag_release_test;
    end
    "fence_flag_lone_write": begin
      fence_flag_lone_write_test = new();
      return fence_flag_lone_write_test;
    end
    "block_issue_answers": begin
      block_issue_answers_test = new();
      return block_issue_answers_test;
    end
    "fence_cpl_in_ingress": begin
      fence_cpl_in_ingress_test = new();
      return fence_cpl_in_ingress_test;
    end
    "block_silent_reads": begin
      block_silent_reads_test = new();
      return block_silent_reads_test;
    end
    "block_stale_msix": begin
      block_stale_msix_test = new();
      return block_stale_msix_test;
    end
    "contain_walk_pieces": begin
      contain_walk_pieces_test = new();
      return contain_walk_pieces_test;
    end
    "block_walk_abort_release": begin
      block_walk_abort_release_test = new();
      return block_walk_abort_release_test;
    end
    "block_ca_order": begin
      block_ca_order_test = new();
      return block_ca_order_test;
    end
    "contain_ca_order": begin
      contain_ca_order_test = new();
      return contain_ca_order_test;
    end
    "tracker_fence_worst": begin
      tracker_fence_worst_test = new();
      return tracker_fence_worst_test;
    end
    "tracker_fence_backlog": begin
      tracker_fence_backlog_test = new();
      return tracker_fence_backlog_test;
    end
    "block_slow_alternating": begin
      block_slow_alternating_test = new();
      return block_slow_alternating_test;
    end
    "block_release_tag_reuse": begin
      block_release_tag_reuse_test = new();
      return block_release_tag_reuse_test;
    end
    "contain_flr_sending": begin
      contain_flr_sending_test = new();
      return contain_flr_sending_test;
    end
    "tx_credit_link_reset": begin
      tx_credit_link_reset_test = new();
      return tx_credit_link_reset_test;
    end
    "stats_stop_removed": begin
      stats_stop_removed_test = new();
      return stats_stop_removed_test;
    end
    "contain_standin_msix": begin
      contain_standin_msix_test = new();
      return contain_standin_msix_test;
    end
    "contain_standin_msix_link": begin
      contain_standin_msix_link_test = new();
      return contain_standin_msix_link_test;
    end
    "contain_standin_msix_hot": begin
      contain_standin_msix_hot_test = new();
      return contain_standin_msix_hot_test;
    end
    "contain_walk_release": begin
      contain_walk_release_test = new();
      return contain_walk_release_test;
    end
    "contain_walk_release_other": begin
      contain_walk_release_other_test = new();
      return contain_walk_release_other_test;
    end
    "contain_block_then_fence": begin
      contain_block_then_fence_test = new();
      return contain_block_then_fence_test;
    end
    "contain_withheld_cas": begin
      contain_withheld_cas_test = new();
      return contain_withheld_cas_test;
    end
    "contain_withheld_cas_hot": begin
      contain_withheld_cas_hot_test = new();
      return contain_withheld_cas_hot_test;
    end
    "contain_withheld_cas_flr": begin
      contain_withheld_cas_flr_test = new();
      return contain_withheld_cas_flr_test;
    end
    "contain_withheld_cas_threshold": begin
      contain_withheld_cas_threshold_test = new();
      return contain_withheld_cas_threshold_test;
    end
    "contain_trickle_cas": begin
      contain_trickle_cas_test = new();
      return contain_trickle_cas_test;
    end
    "contain_trickle_cas_flr": begin
      contain_trickle_cas_flr_test = new();
      return contain_trickle_cas_flr_test;
    end
    "withheld_timeout_cas": begin
      withheld_timeout_cas_test = new();
      return withheld_timeout_cas_test;
    end
    "block_walk_abort_piece", "block_walk_abort_split", "block_walk_abort_readmit",
        "block_walk_abort_at_block", "block_register_read_release": begin
      block_walk_abort_release_test = new();
      return block_walk_abort_release_test;
    end
    default: return null;
  endcase
endfunction
