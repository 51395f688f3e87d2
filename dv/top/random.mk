TOP_TESTS += random_s1 random_s2 random_s3
