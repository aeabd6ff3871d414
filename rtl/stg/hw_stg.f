hw_stg_page.v
hw_stg_oq.v
hw_stg_wr.v
hw_stg_ecc_enc.v
hw_stg_ram.v
hw_stg_rd.v
hw_stg_ecc_dec.v
hw_stg_ecc.v
hw_stg_out.v
hw_stg.v
