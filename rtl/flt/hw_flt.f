hw_flt.v
