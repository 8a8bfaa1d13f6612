// Adagrad engine testbench package

package bzt_ada_tb_pkg;

  import bzt_pkg::*;
  import bzt_ada_pkg::*;

  typedef bit [BeatsPerRow*DataW-1:0] ada_tb_row_t;

  // State store access through a module bound into the state unit, so that
  // tests need no path into the engine
  virtual class bzt_ada_store_access;
    pure virtual function bit reachable();
    pure virtual function state_code_t peek(input int unsigned word);
    pure virtual function void poke(input int unsigned word, input state_code_t code);
  endclass

  bzt_ada_store_access ada_store;

  // Request handed to the host model. A tenant of -1 is the engine's tenant.
  // A request beyond the credits is presented without one and carries no
  // payload, because the engine is expected to refuse it.
  typedef struct {
    int          tenant;
    table_t      table_id;
    row_t        row;
    opcode_e     opcode;
    ada_tb_row_t payload;
    int          gap;
    bit          beyond_credit;
    bit          payload_queued;
  } ada_host_item_t;

  // Payload row queued by the host model. A stray row belongs to no update:
  // it is of another tenant or beyond the payload credits.
  typedef struct {
    ada_tb_row_t     data;
    tenant_t         tid;
    bit              stray;
    longint unsigned release_cycle;
  } ada_host_row_t;

endpackage
