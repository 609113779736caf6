function automatic kntb_test create_split_test(string name);
  kntb_test_split_read_enables split_read_enables_test;
  kntb_test_poisoned_completion poisoned_completion_test;
  kntb_test_poisoned_split_read poisoned_split_read_test;
  kntb_test_completion_log completion_log_test;
  kntb_test_poisoned_join poisoned_join_test;
  kntb_test_join_error join_error_test;
  kntb_test_join_timeout join_timeout_test;
  kntb_test_split_read_errors split_read_errors_test;
  kntb_test_tag8_split_reads tag8_split_reads_test;
  kntb_test_late_completion_churn late_completion_churn_test;
  kntb_test_random_split_errors random_split_errors_test;
  kntb_test_split_backpressure split_backpressure_test;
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
    "poisoned_join": begin
      poisoned_join_test = new();
      return poisoned_join_test;
    end
    "join_error": begin
      join_error_test = new();
      return join_error_test;
    end
    "join_timeout": begin
      join_timeout_test = new();
      return join_timeout_test;
    end
    "split_read_errors": begin
      split_read_errors_test = new();
      return split_read_errors_test;
    end
    "tag8_split_reads": begin
      tag8_split_reads_test = new();
      return tag8_split_reads_test;
    end
    "late_completion_churn": begin
      late_completion_churn_test = new();
      return late_completion_churn_test;
    end
    "random_split_errors": begin
      random_split_errors_test = new();
      return random_split_errors_test;
    end
    "split_backpressure": begin
      split_backpressure_test = new();
      return split_backpressure_test;
    end
    default: return create_register_test(name);
  endcase
endfunction
