hw_inf_fetch.v
hw_inf_code.v
hw_inf_clen.v
hw_inf_tables.v
hw_inf_symbol.v
hw_inf_decode.v
hw_inf_copy.v
hw_inf_line.v
hw_inf_engine.v
hw_inf.v
