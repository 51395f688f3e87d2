TOP_TESTS += wipe_after_jobs
TOP_FULL_TESTS += wipe_after_jobs_logn9
