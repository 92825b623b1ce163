// Test build of the OC and the BC, NUM_PORTS comes from the test runner
-f rtl/sq_ptp.f
-GDMTD_LOG2N=8
-GPPS_PERIOD_NS=64000
-GSYNC_INTERVAL_RESET=4096
-GLOG_SYNC_INTERVAL_RESET=-14
-GANNOUNCE_INTERVAL_RESET=16384
-GLOG_ANNOUNCE_INTERVAL_RESET=-12
-GANNOUNCE_TIMEOUT_RESET=3
-GLINK_TIMER_CYCLES=1024
-GHELPER_KP_RESET=10485760
-GHELPER_KI_RESET=131072
-GMAIN_KP_RESET=10485760
-GMAIN_KI_RESET=131072
-GTIME_KP_RESET=5033165
-GTIME_KI_RESET=0
-GSLEW_LIMIT_RESET=13107
-GDEGLITCH_THR_RESET=16
-GFREQ_MEM_LOG2=6
