`include "kntb_model_poison.svh"
`include "kntb_test_tail_store.svh"
`include "kntb_test_ecc.svh"
`include "kntb_test_drops.svh"

function automatic kntb_test create_path_test(string name);
  kntb_test_read_throughput_split_max read_throughput_split_max_test;
  kntb_test_tail_store tail_store_test;
  kntb_test_tail_store_contain tail_store_contain_test;
  kntb_test_ecc_inject ecc_inject_test;
  kntb_test_bar0_drops bar0_drops_test;
  kntb_test_purge_drops purge_drops_test;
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
    "ecc_inject": begin
      ecc_inject_test = new();
      return ecc_inject_test;
    end
    "bar0_drops": begin
      bar0_drops_test = new();
      return bar0_drops_test;
    end
    "purge_drops": begin
      purge_drops_test = new();
      return purge_drops_test;
    end
    default: return create_split_test(name);
  endcase
endfunction
