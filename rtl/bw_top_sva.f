-f rtl/common_sva.f
