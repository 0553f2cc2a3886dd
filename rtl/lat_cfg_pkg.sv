// Build constants
package lat_cfg_pkg;

  typedef enum logic {
    VARIANT_RAIL = 1'b0,
    VARIANT_IVR  = 1'b1
  } variant_e;

  // Select the build from the file list define
`ifdef LAT_VARIANT_IVR
  localparam variant_e BUILD_VARIANT = VARIANT_IVR;
  localparam int NF = 64;
  localparam int NV = 64;
  localparam int NA = 64;
`else
  localparam variant_e BUILD_VARIANT = VARIANT_RAIL;
  localparam int NF = 16;
  localparam int NV = 4;
  localparam int NA = 16;
`endif

  // Cores per domain
  localparam int CORES_PER_V = 64 / NV;
  localparam int F_PER_V = NF / NV;

endpackage
