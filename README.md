# Nooksack-BPL

Nooksack-BPL is a broadband powerline OFDM baseband with its low MAC, written in SystemVerilog for a single 400 MHz clock in the ASAP7 kit. The RTL is in `rtl/`, the testbenches and the reference model are in `dv/`, and the specification is in `doc/`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

To run the checks that CI runs:

```
make lint test elab
```

`make test` prints one line per test run and ends with a line giving the numbers of passed and failed runs.
