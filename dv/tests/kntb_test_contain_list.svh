`include "kntb_test_contain_stress.svh"
`include "kntb_test_contain_marks.svh"

function automatic kntb_test create_contain_test(string name);
  kntb_test_contain_random contain_random_test;
  kntb_test_contain_two_ports contain_two_ports_test;
  kntb_test_contain_during_purge contain_during_purge_test;
  kntb_test_contain_mark_same_tag contain_mark_same_tag_test;
  kntb_test_contain_mark_release contain_mark_release_test;
  kntb_test_contain_cut_write contain_cut_write_test;
  case (name)
    "contain_random_1", "contain_random_2", "contain_random_3": begin
      contain_random_test = new();
      return contain_random_test;
    end
    "contain_two_ports": begin
      contain_two_ports_test = new();
      return contain_two_ports_test;
    end
    "contain_during_purge": begin
      contain_during_purge_test = new();
      return contain_during_purge_test;
    end
    "contain_mark_same_tag": begin
      contain_mark_same_tag_test = new();
      return contain_mark_same_tag_test;
    end
    "contain_mark_release": begin
      contain_mark_release_test = new();
      return contain_mark_release_test;
    end
    "contain_cut_write": begin
      contain_cut_write_test = new();
      return contain_cut_write_test;
    end
    default: return null;
  endcase
endfunction
