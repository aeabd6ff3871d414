hw_flt_slice.v
hw_flt_pack.v
hw_flt_sel.v
hw_flt_bmi.v
hw_flt_compact_level.v
hw_flt_compact.v
hw_flt_bmo.v
hw_flt.v
