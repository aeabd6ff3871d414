hw_stg.v
