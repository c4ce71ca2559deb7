// Header ID window test processes
`TB_TEST(window_corrupt, test_window_corrupt())
`TB_TEST(window_jump_one, test_window_jump(1'b0))
`TB_TEST(window_jump_all, test_window_jump(1'b1))
`TB_TEST(window_run_start, test_window_run_start())
`TB_TEST(window_limits, test_window_limits())
`TB_TEST(window_trigger, test_window_trigger())
`TB_TEST(window_dropped, test_window_dropped())
`TB_TEST(window_meet, test_window_meet())
