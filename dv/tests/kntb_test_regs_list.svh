`include "kntb_test_aperture.svh"
`include "kntb_test_regs_reset.svh"
`include "kntb_test_regs_lock.svh"

function automatic kntb_test create_register_test(string name);
  kntb_test_aperture_half aperture_half_test;
  kntb_test_regs_reset regs_reset_test;
  kntb_test_regs_lock regs_lock_test;
  case (name)
    "aperture_half": begin
      aperture_half_test = new();
      return aperture_half_test;
    end
    "regs_reset": begin
      regs_reset_test = new();
      return regs_reset_test;
    end
    "regs_lock": begin
      regs_lock_test = new();
      return regs_lock_test;
    end
    default: return null;
  endcase
endfunction
