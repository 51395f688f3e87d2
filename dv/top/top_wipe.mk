TOP_TESTS += wipe_after_jobs reset_wipe
TOP_FULL_TESTS += wipe_after_jobs_logn9 reset_wipe_logn9
