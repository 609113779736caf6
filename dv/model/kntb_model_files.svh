`include "kntb_model_regs.svh"
`include "kntb_model_expect.svh"
`include "kntb_model_memory.svh"
`include "kntb_ref_model.svh"
