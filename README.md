# Keelback-FEC

Keelback-FEC is a four-carrier, hard-decision staircase FEC block for 400G-class coherent optics. Each carrier runs a staircase code of rate 239/255 on 510 x 510 bit blocks with triple-error-correcting BCH component codes, and all carriers share a pool of sixteen syndrome decoders. The RTL is Verilog-2005 with SystemVerilog checkers, for one 400 MHz clock.

The specification is doc/interface.rst.

## Test

```
make lint test elab
```

This is the command CI runs. It needs Verilator 5, slang, Yosys with read_slang, g++ and Python 3 with the packages in dv/model/requirements.txt.
