// Top-level test registry

#pragma once

#include <functional>
#include <map>
#include <string>

#include "env.h"

using TestFn = std::function<void(Env&)>;

const std::map<std::string, TestFn>& test_registry();
