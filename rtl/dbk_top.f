-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
-f rtl/link_rx/link_rx.f
-f rtl/tower_cal/tower_cal.f
-f rtl/tower_stream/tower_stream.f
-f rtl/egamma/egamma.f
-f rtl/pileup/pileup.f
-f rtl/jet/jet.f
-f rtl/sorter/sorter.f
-f rtl/esums/esums.f
-f rtl/out_fmt/out_fmt.f
-f rtl/readout/readout.f
-f rtl/spy/spy.f
-f rtl/top/top.f
