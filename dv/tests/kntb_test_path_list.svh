`include "kntb_test_tail_store.svh"

function automatic kntb_test create_path_test(string name);
  kntb_test_read_throughput_split_max read_throughput_split_max_test;
  kntb_test_tail_store tail_store_test;
  kntb_test_tail_store_contain tail_store_contain_test;
  case (name)
    "read_throughput_split_max": begin
      read_throughput_split_max_test = new();
      return read_throughput_split_max_test;
    end
    "tail_store": begin
      tail_store_test = new();
      return tail_store_test;
    end
    "tail_store_contain": begin
      tail_store_contain_test = new();
      return tail_store_contain_test;
    end
    default: return create_split_test(name);
  endcase
endfunction
