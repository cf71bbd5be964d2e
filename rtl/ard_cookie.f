+incdir+rtl
rtl/ard_cookie_add.v
rtl/ard_cookie_round.v
rtl/ard_cookie_sip.v
rtl/ard_cookie.v
