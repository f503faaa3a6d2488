-F kl_slice.f
