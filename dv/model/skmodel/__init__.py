"""Reference model, CutSplit image builder and rule-set generators.

Put dv/model on the Python path and import the submodules: ``fields``
(formats), ``geometry`` (parameters and depths), ``refmodel`` (RefModel),
``builder`` (build_tree, partition), ``walker`` (walk), ``rulegen``
(rule-set and key generators), ``regs`` (register header) and ``ecc``.
"""

from . import builder, ecc, fields, geometry, refmodel, rulegen, walker
from .builder import BuildError, TreeImage, build_profile, build_tree, partition
from .fields import Action, Descriptor, Key, Result, Rule
from .geometry import Bounds, Geometry, even_bounds
from .refmodel import ModelError, RefModel
from .walker import walk

__all__ = [
    "Action",
    "Bounds",
    "BuildError",
    "Descriptor",
    "Geometry",
    "Key",
    "ModelError",
    "RefModel",
    "Result",
    "Rule",
    "TreeImage",
    "build_profile",
    "build_tree",
    "builder",
    "ecc",
    "even_bounds",
    "fields",
    "geometry",
    "partition",
    "refmodel",
    "rulegen",
    "walk",
    "walker",
]
