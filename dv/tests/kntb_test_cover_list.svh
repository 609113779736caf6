`include "kntb_test_cover.svh"

function automatic kntb_test create_cover_test(string name);
  kntb_test_split_sizes split_sizes_test;
  kntb_test_contain_phases contain_phases_test;
  kntb_test_tail_store_limit tail_store_limit_test;
  kntb_test_block_drops block_drops_test;
  case (name)
    "split_sizes": begin
      split_sizes_test = new();
      return split_sizes_test;
    end
    "contain_phases_0", "contain_phases_1", "contain_phases_2", "contain_phases_3": begin
      contain_phases_test = new(name.substr(name.len() - 1, name.len() - 1).atoi());
      return contain_phases_test;
    end
    "tail_store_limit": begin
      tail_store_limit_test = new();
      return tail_store_limit_test;
    end
    "block_drops": begin
      block_drops_test = new();
      return block_drops_test;
    end
    default: return create_limit_test(name);
  endcase
endfunction
