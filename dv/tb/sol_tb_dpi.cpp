#include "verilated.h"

// errors reported through $error, assertion failures of the design included
extern "C" int sol_tb_error_count() { return Verilated::threadContextp()->errorCount(); }
