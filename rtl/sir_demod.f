+incdir+rtl/common
-f rtl/common/files.f
-f rtl/regfile/files.f
-f rtl/mixer/files.f
-f rtl/cic/files.f
-f rtl/filter/files.f
-f rtl/timing/files.f
-f rtl/acq/files.f
-f rtl/equalizer/files.f
-f rtl/frame_sync/files.f
-f rtl/header/files.f
-f rtl/carrier/files.f
-f rtl/demapper/files.f
-f rtl/outbuf/files.f
rtl/sir_demod.v
