// Admission, BUSY and trigger-path test processes
`TB_TEST(admission_busy, test_admission_busy())
`TB_TEST(admission_headroom, test_admission_headroom())
`TB_TEST(admission_lossy_load, test_admission_lossy_load())
`TB_TEST(admission_lossy_charge, test_admission_lossy_charge())
`TB_TEST(admission_cfg_accept, test_admission_cfg_accept())
`TB_TEST(admission_run_accept, test_admission_run_accept())
`TB_TEST(admission_refused_id, test_admission_refused_id())
