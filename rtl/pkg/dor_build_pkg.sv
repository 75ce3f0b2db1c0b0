// The two shipped builds
package dor_build_pkg;

  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

`ifdef DOR_BUILD_SMALL
  localparam build_e DefaultBuild = BUILD_SMALL;
`else
  localparam build_e DefaultBuild = BUILD_LARGE;
`endif

  function automatic int unsigned num_cores(build_e build);
    return (build == BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned itcm_bytes(build_e build);
    return (build == BUILD_LARGE) ? 65536 : 32768;
  endfunction

  function automatic int unsigned dtcm_bytes(build_e build);
    return (build == BUILD_LARGE) ? 65536 : 32768;
  endfunction

  // SPI channels: gyros first, the magnetometer last
  function automatic int unsigned num_spi(build_e build);
    return (build == BUILD_LARGE) ? 4 : 2;
  endfunction

  function automatic int unsigned num_gyros(build_e build);
    return (build == BUILD_LARGE) ? 3 : 1;
  endfunction

  function automatic int unsigned num_uart(build_e build);
    return (build == BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned num_wheels(build_e build);
    return (build == BUILD_LARGE) ? 4 : 2;
  endfunction

  function automatic int unsigned num_mtq(build_e build);
    return (build == BUILD_LARGE) ? 3 : 0;
  endfunction

  // A port group of zero members is kept one wide and held inactive
  function automatic int unsigned port_width(int unsigned count);
    return (count == 0) ? 1 : count;
  endfunction

endpackage
