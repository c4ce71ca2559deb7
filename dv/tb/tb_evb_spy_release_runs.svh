// Spy release test processes
`TB_TEST(spy_release_cached, test_spy_release_read(1 << ReleaseDataCached))
`TB_TEST(spy_release_fresh, test_spy_release_read(1 << ReleaseDataFresh))
`TB_TEST(spy_release_jump, test_spy_release_read(1 << ReleaseDataJump))
`TB_TEST(spy_release_desc, test_spy_release_read(ReleaseDescKinds))
`TB_TEST(spy_info_crc, test_spy_info_error(FaultCrc))
`TB_TEST(spy_info_length, test_spy_info_error(FaultTlastEarly))
