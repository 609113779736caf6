`include "kntb_test_contain_reuse.svh"

function automatic kntb_test create_fence_test(string name);
  kntb_test_contain_mark_entry_reuse contain_mark_entry_reuse_test;
  case (name)
    "contain_mark_entry_reuse": begin
      contain_mark_entry_reuse_test = new();
      return contain_mark_entry_reuse_test;
    end
    default: return null;
  endcase
endfunction
