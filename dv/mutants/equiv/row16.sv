  // split: u_factor\.g_im_q 36
  // relax: u_factor\.g_im_q\[(323:288|611:576|647:612|899:864|935:900|971:936|1187:1152|1223:1188|1259:1224|1295:1260|1475:1440|1511:1476|1547:1512|1583:1548|1619:1584|1763:1728|1799:1764|1835:1800|1871:1836|1907:1872|1943:1908|2051:2016|2087:2052|2123:2088|2159:2124|2195:2160|2231:2196|2267:2232)\]
  // The Gram stage drives the lower triangle of its imaginary output with a constant, which the
  // factor stage loads with the rest. The result reads only entries on or above the diagonal.
