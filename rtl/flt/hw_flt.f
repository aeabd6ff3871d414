hw_flt_pack.v
hw_flt.v
