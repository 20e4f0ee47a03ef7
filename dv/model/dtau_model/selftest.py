def run(namespace):
    """Runs every test_ function of a module's namespace and returns the exit status."""
    failed = 0
    tests = [(name, fn) for name, fn in sorted(namespace.items()) if name.startswith("test_")]
    for name, function in tests:
        try:
            function()
            print(f"PASS {name}")
        except Exception as error:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(error).__name__}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0
