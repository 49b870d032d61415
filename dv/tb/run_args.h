// Plusargs of the run

#pragma once

#include <string>

// Value of +NAME=VALUE on the command line, empty when absent; each Dut build defines it
std::string run_plusarg(const char* name);
