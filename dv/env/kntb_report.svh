int unsigned kntb_error_count = 0;
int unsigned kntb_error_limit = 20;

// failures are counted so that one run shows several cases before it stops
function automatic void kntb_error(string text);
  kntb_error_count++;
  $display("ERROR: %s", text);
  if (kntb_error_count >= kntb_error_limit) begin
    $display("TEST FAILED: stopped after %0d errors", kntb_error_count);
    $fatal(1, "too many errors");
  end
endfunction
