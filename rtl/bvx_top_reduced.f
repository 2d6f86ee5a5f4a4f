+define+BVX_REDUCED
-f rtl/bvx_top.f
