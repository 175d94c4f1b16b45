-f rtl/lib/reset_sync_check.f
-f rtl/uart/check.f
-f rtl/host/check.f
-f rtl/mmio/check.f
-f rtl/core/check.f
