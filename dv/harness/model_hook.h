// Reference model binding
#pragma once

#include "wk_model.h"
