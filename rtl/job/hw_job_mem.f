hw_job_rd.v
hw_job_wr.v
