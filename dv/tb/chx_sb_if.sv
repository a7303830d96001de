// Scoreboard hooks called by the testbench agents
//
// The reference scoreboard extends chx_sb_if and is handed to the environment
// before reset. Agents call the hooks at the cycle the event is visible to the
// agent (negedge sampling), after the agent has updated its own state. Line
// addresses are PA[39:6]. Data is the 64-byte line, byte 0 in bits 7:0. Every
// hook has an empty default so a partial implementation still builds.
//
// connect() and connect_obs() are called once per slice with that slice's port
// interface and acceptance probe, and connect_apb() once with the APB port, so the
// scoreboard can watch passively. Tests
// that make the node answer with FAULT on purpose call allow_fault_completions().
// Before final_check() every line still held by a cluster is reported once more
// with load_done(), so dirty copies can be compared. reset() is called whenever the
// testbench applies reset, after which every cache is empty. final_check()
// is called once traffic has drained and returns the number of mismatches.

package chx_sb_pkg;

  virtual class chx_sb_if;

    // port access
    virtual function void connect(int slice, virtual chx_slice_if vif);
    endfunction

    virtual function void connect_obs(int slice, virtual chx_obs_if obs);
    endfunction

    virtual function void connect_apb(virtual chx_apb_if apb);
    endfunction

    virtual function void allow_fault_completions(bit on);
    endfunction

    // a test has made this many CompData beats of the slice carry FAULT through an
    // uncorrectable read-data FIFO word
    virtual function void expect_data_faults(int slice, int beats);
    endfunction

    // a double-bit error is injected into a set, which may enter the quarantine table
    virtual function void quarantine(int slice, int set, bit on);
    endfunction

    virtual function void reset();
    endfunction

    // cluster cache state after every change (CHX_ST_* code)
    virtual function void cache_state_changed(int agent, bit [33:0] line, int state);
    endfunction

    // cluster store: counter in bytes 0 to 7 after the increment
    virtual function void store_done(int agent, bit [33:0] line, longint unsigned value);
    endfunction

    // cluster load or I/O ReadOnce: the whole line as the agent saw it
    virtual function void load_done(int agent, bit [33:0] line, bit [511:0] data);
    endfunction

    // I/O WriteUnique completed (Comp received): bytes written under mask
    virtual function void write_done(int agent, bit [33:0] line, bit [511:0] data, bit [63:0] mask,
                                     bit ordered, int err);
    endfunction

    // any completion with FAULT status (request opcode from chx_defines.vh)
    virtual function void error_completion(int agent, bit [33:0] line, int opcode);
    endfunction

    // transactions, rebuilds and memory writes the node has yet to finish
    virtual function int open_items();
      return 0;
    endfunction

    virtual function int final_check();
      return 0;
    endfunction

  endclass

endpackage
