hw_inf.v
