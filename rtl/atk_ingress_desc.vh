// Packet descriptor passed from the header checks to the message walker.
`ifndef ATK_INGRESS_DESC_VH
`define ATK_INGRESS_DESC_VH

`define ATK_ID_SOF        53:0
`define ATK_ID_SESSION    133:54
`define ATK_ID_SEQ        197:134
`define ATK_ID_COUNT      213:198
`define ATK_ID_PL_END     229:214  // frame offset just past the UDP payload
`define ATK_ID_PL_START   236:230  // frame offset of the first UDP payload byte
`define ATK_ID_LINE       238:237
`define ATK_ID_FEED       243:239
`define ATK_ID_HEARTBEAT  244
`define ATK_ID_ADMIT      245
`define ATK_ID_W          246

`endif
