-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/time/time.f
-f rtl/tc/tc.f
-f rtl/mac/mac.f
-f rtl/host/host.f
-f rtl/chan/chan.f
-f rtl/pipe/pipe.f
-f rtl/streamid/streamid.f
-f rtl/filter/filter.f
-f rtl/meter/meter.f
-f rtl/frer/frer.f
-f rtl/buf/buf.f
-f rtl/egress/egress.f
-f rtl/top/top.f
