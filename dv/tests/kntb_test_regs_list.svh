`include "kntb_test_aperture.svh"
`include "kntb_test_regs_reset.svh"
`include "kntb_test_regs_lock.svh"
`include "kntb_test_irq.svh"
`include "kntb_test_stats.svh"
`include "kntb_test_msix.svh"
`include "kntb_test_regs_map.svh"
`include "kntb_test_regs_staging.svh"

function automatic kntb_test create_register_test(string name);
  kntb_test_aperture_half aperture_half_test;
  kntb_test_regs_reset regs_reset_test;
  kntb_test_regs_lock regs_lock_test;
  kntb_test_irq_causes irq_causes_test;
  kntb_test_irq_timeout irq_timeout_test;
  kntb_test_irq_contained irq_contained_test;
  kntb_test_stats_counters stats_counters_test;
  kntb_test_msix_order msix_order_test;
  kntb_test_regs_map regs_map_test;
  kntb_test_regs_staging regs_staging_test;
  kntb_test_regs_reset_values regs_reset_values_test;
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
    "irq_causes": begin
      irq_causes_test = new();
      return irq_causes_test;
    end
    "irq_timeout": begin
      irq_timeout_test = new();
      return irq_timeout_test;
    end
    "irq_contained": begin
      irq_contained_test = new();
      return irq_contained_test;
    end
    "stats_counters": begin
      stats_counters_test = new();
      return stats_counters_test;
    end
    "msix_order": begin
      msix_order_test = new();
      return msix_order_test;
    end
    "regs_map": begin
      regs_map_test = new();
      return regs_map_test;
    end
    "regs_staging": begin
      regs_staging_test = new();
      return regs_staging_test;
    end
    "regs_reset_values": begin
      regs_reset_values_test = new();
      return regs_reset_values_test;
    end
    default: return create_contain_test(name);
  endcase
endfunction
