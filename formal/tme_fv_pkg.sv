// Reduced configurations of the proofs
package tme_fv_pkg;
  import tme_pkg::*;

  // Ring slot counts cut down, the rest as in the build
  function automatic tme_cfg_t ring_cfg(bit large_build, int unsigned full_slots, int unsigned h_slots);
    tme_cfg_t cfg;
    cfg = large_build ? TmeCfgLarge : TmeCfgSmall;
    cfg.FullSlots = full_slots;
    cfg.HSlots = h_slots;
    return cfg;
  endfunction
endpackage
