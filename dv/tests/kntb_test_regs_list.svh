`include "kntb_test_aperture.svh"

function automatic kntb_test create_register_test(string name);
  kntb_test_aperture_half aperture_half_test;
  case (name)
    "aperture_half": begin
      aperture_half_test = new();
      return aperture_half_test;
    end
    default: return null;
  endcase
endfunction
