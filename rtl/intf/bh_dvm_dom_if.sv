// =============================================================================
// bh_dvm_dom_if.sv : DVM domain membership and owed answers
// =============================================================================

interface bh_dvm_dom_if;
  import bh_pkg::*;
  import bh_dvm_pkg::*;

  // Connected nodes whose ENABLE bit is set. A non-sync broadcast starting
  // this cycle captures these, less its requester. Registered in the domain
  // unit.
  logic [DVM_NODES-1:0] members;

  // Nodes in ON with the strap set, whatever their ENABLE bit. Same timing as
  // members. A Sync broadcast also captures the connected nodes that still
  // owe a Sync answer.
  logic [DVM_NODES-1:0] connected;

  // Nodes that a captured broadcast still owes a part to or waits on for an
  // answer. A capture in cycle t shows here from cycle t+1. The domain drops
  // a SYSCOACK only after the node has been out of the connected vector for
  // two cycles and its bit here is clear.
  logic [DVM_NODES-1:0] owed;

  modport domain(output members, output connected, input owed);
  modport core(input members, input connected, output owed);
endinterface
