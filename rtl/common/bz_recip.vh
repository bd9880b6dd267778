// Latency of bz_recip from rcp_in_valid to rcp_out_valid, in cycles
localparam integer BZ_RECIP_LAT = 5;
