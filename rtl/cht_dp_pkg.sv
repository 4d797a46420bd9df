package cht_dp_pkg;

  import cht_pkg::*;

  // one data path command, decoded when it is queued
  typedef struct packed {
    logic       valid;
    logic       array_read;
    logic       fb_read;
    logic       wdb_read;
    logic       install;
    logic       from_fb;
    logic       merge;
    logic       array_write;
    logic       fb_write;
    logic       wb_write;
    logic       rsp;
    logic       rsp_b;
    logic       error;
    logic       wdb_free;
    logic       fb_release;
    slot_t      slot;
    mshr_idx_t  entry;
    wb_idx_t    wb_idx;
    axi_id_t    id;
    logic [7:0] len;
    logic       first_half;
    wdb_idx_t   wdb_slot;
  } cmd_t;

endpackage
