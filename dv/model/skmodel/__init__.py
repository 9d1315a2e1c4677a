"""Reference model, CutSplit image builder and rule-set generators.

Put dv/model on the Python path and import the submodules: ``fields``
(formats), ``geometry`` (parameters and depths), ``refmodel`` (RefModel),
``builder`` (build_tree, build_route_table, partition), ``walker`` (walk),
``rulegen`` (rule-set, route-set and key generators), ``lpm`` (a
longest-prefix search kept apart from the rest), ``regs`` (register header),
``ecc``, ``meter`` (meter rows, profiles, clocks and arithmetic) and
``token_bucket`` (a two-rate marker kept apart from the meter model).
"""

from . import builder, ecc, fields, geometry, lpm, meter, refmodel, rulegen, token_bucket, walker
from .builder import BuildError, TreeImage, build_profile, build_route_table, build_tree, partition
from .fields import Action, Descriptor, Key, Result, RouteSelect, Rule
from .geometry import Bounds, Geometry, even_bounds
from .meter import MeterProfile, MeterRow
from .refmodel import ModelError, RefModel
from .walker import walk

__all__ = [
    "Action",
    "Bounds",
    "BuildError",
    "Descriptor",
    "Geometry",
    "Key",
    "MeterProfile",
    "MeterRow",
    "ModelError",
    "RefModel",
    "Result",
    "RouteSelect",
    "Rule",
    "TreeImage",
    "build_profile",
    "build_route_table",
    "build_tree",
    "builder",
    "ecc",
    "even_bounds",
    "fields",
    "geometry",
    "lpm",
    "meter",
    "partition",
    "refmodel",
    "rulegen",
    "token_bucket",
    "walk",
    "walker",
]
