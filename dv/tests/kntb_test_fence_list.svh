`include "kntb_test_contain_reuse.svh"
`include "kntb_test_contain_epochs.svh"
`include "kntb_test_msix_stop.svh"
`include "kntb_test_fence_drops.svh"
`include "kntb_test_contain_held.svh"
`include "kntb_test_contain_first.svh"
`include "kntb_test_fault_list.svh"

function automatic kntb_test create_fence_test(string name);
  kntb_test_contain_mark_entry_reuse contain_mark_entry_reuse_test;
  kntb_test_contain_mark_two_releases contain_mark_two_releases_test;
  kntb_test_msix_stop_drop msix_stop_drop_test;
  kntb_test_fence_drops fence_drops_test;
  kntb_test_contain_release_held contain_release_held_test;
  kntb_test_contain_mark_first_held contain_mark_first_held_test;
  case (name)
    "contain_mark_entry_reuse": begin
      contain_mark_entry_reuse_test = new();
      return contain_mark_entry_reuse_test;
    end
    "contain_mark_two_releases": begin
      contain_mark_two_releases_test = new();
      return contain_mark_two_releases_test;
    end
    "msix_stop_drop": begin
      msix_stop_drop_test = new();
      return msix_stop_drop_test;
    end
    "fence_drops": begin
      fence_drops_test = new();
      return fence_drops_test;
    end
    "contain_release_held": begin
      contain_release_held_test = new();
      return contain_release_held_test;
    end
    "contain_mark_first_held": begin
      contain_mark_first_held_test = new();
      return contain_mark_first_held_test;
    end
    default: return create_fault_test(name);
  endcase
endfunction
