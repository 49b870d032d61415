// Checks at the end of every top-level test

#include "tests.h"

void end_of_test_checks(Env& env) { (void)env; }
