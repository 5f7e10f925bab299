rtl/ni/nk_ni.v
rtl/ni/nk_ni_home.v
rtl/ni/nk_ni_hrsp.v
rtl/ni/nk_ni_req.v
rtl/ni/nk_ni_rsp.v
