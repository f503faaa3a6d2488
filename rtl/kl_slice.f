-F kl_lib.f
slice/kl_slice.v
