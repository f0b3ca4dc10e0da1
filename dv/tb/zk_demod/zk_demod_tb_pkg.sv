package zk_demod_tb_pkg;

  localparam int PACKET_BYTES = 188;

  typedef struct {
    byte unsigned data[PACKET_BYTES];
    logic [2:0]   user;
    longint       first_cycle;
    longint       last_cycle;
  } packet_t;

endpackage
