function automatic kntb_test create_split_test(string name);
  kntb_test_split_read_enables split_read_enables_test;
  kntb_test_poisoned_completion poisoned_completion_test;
  kntb_test_poisoned_split_read poisoned_split_read_test;
  kntb_test_completion_log completion_log_test;
  case (name)
    "split_read_enables": begin
      split_read_enables_test = new();
      return split_read_enables_test;
    end
    "poisoned_completion": begin
      poisoned_completion_test = new();
      return poisoned_completion_test;
    end
    "poisoned_split_read": begin
      poisoned_split_read_test = new();
      return poisoned_split_read_test;
    end
    "completion_log": begin
      completion_log_test = new();
      return completion_log_test;
    end
    default: return create_register_test(name);
  endcase
endfunction
