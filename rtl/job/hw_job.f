-F hw_job_mem.f
hw_job_regs.v
hw_job_fetch.v
hw_job_table.v
hw_job.v
