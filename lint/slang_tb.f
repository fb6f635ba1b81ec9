// Testbench additions to lint/slang.f

// Modules without a time unit take the one the simulator and Verilator are given.
--timescale 1ns/1ps

// Class constructors and setters take arguments named like the fields they set (this.x = x).
-Wno-shadow-value

// The environment's classes serve several testbenches, and each calls only part of them.
-Wno-unused-class-method
