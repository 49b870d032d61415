// Top-level test registry

#pragma once

#include <functional>
#include <map>
#include <string>

#include "env.h"

using TestFn = std::function<void(Env&)>;

const std::map<std::string, TestFn>& test_registry();

// Tests defined in other files register themselves with a static TestRegistrar
std::map<std::string, TestFn>& extra_tests();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn) { extra_tests().emplace(name, std::move(fn)); }
};

// Checks run at the end of every top-level test on the real design
void end_of_test_checks(Env& env);
