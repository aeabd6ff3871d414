-F hw_job_mem.f
hw_job_regs.v
hw_job_fetch.v
hw_job_config.v
hw_job_slots.v
hw_job.v
